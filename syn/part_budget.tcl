# Part port budgets from the timing of the whole unit

foreach lef $::env(HGM_LEFS) {
  read_lef $lef
}
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
foreach netlist $::env(HGM_NETLIST) {
  read_verilog $netlist
}
link_design -hier $::env(HGM_TOP)
read_sdc $::env(HGM_SDC)
set period [get_property [get_clocks clk] period]
set clock_ports [get_full_name [get_property [get_clocks clk] sources]]

# Buffer the reset and the high-fanout nets, as placement will. Unbuffered, a net
# of a thousand loads would charge its slew to every path through the part.
set reset [get_ports -quiet rst_n]
if {[llength $reset] > 0} {
  insert_buffer -buffer_cell BUFx2_ASAP7_75t_R -net [get_nets rst_n] \
    -buffer_name rst_n_port_buffer -net_name rst_n_buffered
}
puts "part_budget: buffering high-fanout nets"
repair_design

# Read a timing figure, or nothing for a pin without one
proc figure {pin property} {
  set value [get_property $pin $property]
  if {![string is double -strict $value] || abs($value) > 1e20} {
    return {}
  }
  return $value
}

# Take the worst arrival and required time at either corner over a set of leaf
# pins, as arrival and required at the latest and earliest edge
proc worst_times {pins} {
  set times {}
  foreach pin $pins {
    foreach edge {rise fall} {
      set late [figure $pin arrival_max_$edge]
      set setup [figure $pin slack_max_$edge]
      set early [figure $pin arrival_min_$edge]
      set hold [figure $pin slack_min_$edge]
      if {$late ne {} && $setup ne {}} {
        dict lappend times late $late
        dict lappend times required [expr {$late + $setup}]
      }
      if {$early ne {} && $hold ne {}} {
        dict lappend times early $early
        dict lappend times hold [expr {$early - $hold}]
      }
    }
  }
  set worst {}
  foreach {key pick} {late max required min early min hold max} {
    if {[dict exists $times $key]} {
      dict set worst $key [tcl::mathfunc::$pick {*}[dict get $times $key]]
    }
  }
  return $worst
}

# Find the leaf pins across each port of the part instances: the loads inside an
# input, and the loads outside an output, top-level ports included
proc boundary {instances} {
  global clock_ports
  set directions {}
  set loadsets {}
  foreach instance $instances {
    set prefix "[get_full_name $instance]/"
    foreach pin [get_pins -of_objects $instance] {
      set port [get_property $pin name]
      set direction [get_property $pin direction]
      set input [expr {$direction eq "input"}]
      set loads {}
      set clock 0
      set iterator [$pin connected_pin_iterator]
      while {[$iterator has_next]} {
        set other [$iterator next]
        if {[get_property $other is_hierarchical]} {
          continue
        }
        if {[lsearch -exact $clock_ports [get_full_name $other]] >= 0} {
          set clock 1
        }
        set inside [string equal -length [string length $prefix] $prefix [get_full_name $other]]
        set port_pin [get_property $other is_port]
        set load [expr {$port_pin ? [get_property $other direction] eq "output"
                        : [get_property $other direction] eq "input"}]
        if {$load && $inside == $input} {
          lappend loads $other
        }
      }
      $iterator finish
      if {!$clock} {
        dict set directions $port $direction
        dict lappend loadsets $port $loads
      }
    }
  }
  return [list $directions $loadsets]
}

set parts $::env(HGM_PARTS)
set boundaries {}
foreach part $parts {
  set instances [get_cells -hierarchical -filter "ref_name == $part"]
  puts "part_budget: $part has [llength $instances] instances"
  dict set boundaries $part [boundary $instances]
}

# Time the unit with its own port budgets, then with none, which leaves the
# arrival and required time of the logic alone
proc measure {} {
  global boundaries
  set result {}
  dict for {part ports} $boundaries {
    dict for {port sets} [lindex $ports 1] {
      dict set result $part $port [lmap loads $sets {worst_times $loads}]
    }
  }
  return $result
}
set budgeted [measure]
set_input_delay -max 0 -clock clk [all_inputs -no_clocks]
set_output_delay -max 0 -clock clk [all_outputs]
set bare [measure]

# Budget each port from the worst instance. The pre-layout slack of the worst
# path through the port is shared along the path in proportion to its logic
# delay, which leaves a path through the part the same share on both of its
# sides. The unit's own port budgets are fixed and take no share. The side
# outside the part takes at most half of a positive slack, because a port that
# meets a flop without logic still needs wire and clock skew in the part
# layout. Half of the hold slack is left to the part.
proc budget {direction times bare} {
  global period
  set result {}
  if {![dict exists $times late] || ![dict exists $bare late]} {
    return $result
  }
  set arrival [dict get $times late]
  set required [dict get $times required]
  set slack [expr {$required - $arrival}]
  set before [dict get $bare late]
  set after [expr {$period - [dict get $bare required]}]
  set outside [expr {$direction eq "input" ? $before : $after}]
  set share [expr {$before + $after > 0 ? $slack * $outside / ($before + $after) : 0.0}]
  if {$slack > 0} {
    set share [expr {min($share, $slack / 2)}]
  }
  if {$direction eq "input"} {
    dict set result max [expr {$arrival + $share}]
  } else {
    dict set result max [expr {$period - $required + $share}]
  }
  dict set result slack $slack
  if {[dict exists $times early]} {
    set early [dict get $times early]
    set held [expr {max($early - [dict get $times hold], 0.0)}]
    set min [expr {$early - $held / 2}]
    dict set result min [expr {$direction eq "input" ? $min : -$min}]
  }
  return $result
}

foreach part $parts {
  set file [file join $::env(HGM_BUDGETS) $part.sdc]
  set channel [open $file.new w]
  puts $channel "# Port budgets of $part from the timing of $::env(HGM_TOP) before layout"
  puts $channel "# Generated by syn/part_budget.tcl. Do not edit by hand."
  puts $channel "source $::env(HGM_SDC)"
  set budgets 0
  set unbudgeted {}
  set worst {}
  dict for {port sets} [dict get $budgeted $part] {
    set direction [dict get [lindex [dict get $boundaries $part] 0] $port]
    set merged {}
    foreach times $sets loose [dict get $bare $part $port] {
      set figures [budget $direction $times $loose]
      foreach {key pick} {max max min min} {
        if {[dict exists $figures $key]} {
          set value [dict get $figures $key]
          if {[dict exists $merged $key]} {
            set value [tcl::mathfunc::$pick $value [dict get $merged $key]]
          }
          dict set merged $key $value
        }
      }
      if {[dict exists $figures slack] && ($worst eq {} || [dict get $figures slack] < [lindex $worst 0])} {
        set worst [list [dict get $figures slack] $port]
      }
    }
    set object "\[get_ports {$port}\]"
    set kind [expr {$direction eq "input" ? "input" : "output"}]
    if {![dict exists $merged max]} {
      lappend unbudgeted $port
      puts $channel "set_false_path -[expr {$direction eq "input" ? "from" : "to"}] $object"
      continue
    }
    incr budgets
    puts $channel [format "set_%s_delay -max %.1f -clock clk {*}\$reference %s" $kind [dict get $merged max] $object]
    if {[dict exists $merged min]} {
      puts $channel [format "set_%s_delay -min %.1f -clock clk {*}\$reference %s" $kind [dict get $merged min] $object]
    }
  }
  close $channel
  file rename -force $file.new $file
  puts "part_budget: $part has $budgets budgeted ports and [llength $unbudgeted] without a timed path"
  if {$worst ne {}} {
    puts [format "part_budget: %s worst pre-layout setup slack through a port %.1f ps (%s)" \
      $part {*}$worst]
  }
}
