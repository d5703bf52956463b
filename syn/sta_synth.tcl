# Slow-corner timing of a synthesized netlist, before placement

foreach lef $::env(HGM_LEFS) {
  read_lef $lef
}
foreach lib $::env(HGM_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(HGM_NETLIST) {
  read_verilog $netlist
}
link_design $::env(HGM_TOP)
read_sdc $::env(HGM_SDC)

# Leave the reset out until its tree is built below
set reset [get_ports -quiet rst_n]
if {[llength $reset] > 0} {
  set_false_path -from $reset
}

set report $::env(HGM_REPORT)
set channel [open $report w]

# List the nets of highest fanout, which the layout will buffer
set fanouts {}
foreach net [[ord::get_db_block] getNets] {
  set sinks [expr {[$net getITermCount] + [$net getBTermCount] - 1}]
  if {$sinks >= 64 && [$net getSigType] == "SIGNAL"} {
    lappend fanouts [list $sinks [$net getName]]
  }
}
puts $channel "Nets of highest fanout"
foreach entry [lrange [lsort -integer -decreasing -index 0 $fanouts] 0 9] {
  puts $channel [format "  %7d  %s" {*}$entry]
}
puts $channel [format "Unbuffered worst setup slack %.1f ps" [sta::worst_slack -max]]
close $channel

# Name the unit of an instance by its top-level instance name
proc unit_of {name} {
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} $name -> unit]} {
    return $unit
  }
  return "(top)"
}

proc count_of {table key} {
  if {[dict exists $table $key]} {
    return [dict get $table $key]
  }
  return 0
}

# Give a mapped cell of a flattened unit, which has lost the unit's name, to the
# unit of the first named cell in its fanout
proc owner_of {inst} {
  global owners
  set name [$inst getName]
  if {[dict exists $owners $name]} {
    return [dict get $owners $name]
  }
  set unit [unit_of $name]
  dict set owners $name $unit
  if {$unit ne "(top)"} {
    return $unit
  }
  foreach iterm [$inst getITerms] {
    if {![$iterm isOutputSignal]} {
      continue
    }
    set net [$iterm getNet]
    if {$net eq "NULL"} {
      continue
    }
    foreach sink [$net getITerms] {
      if {![$sink isInputSignal]} {
        continue
      }
      set found [owner_of [$sink getInst]]
      if {$found ne "(top)"} {
        dict set owners $name $found
        return $found
      }
    }
  }
  return "(top)"
}

# Count cells and area of each unit before buffering. The fanout walk can run
# down a long carry chain, so the recursion limit is raised.
interp recursionlimit {} 200000
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set owners [dict create]
set unit_cells [dict create]
set unit_area [dict create]
foreach inst [$block getInsts] {
  set unit [owner_of $inst]
  set master [$inst getMaster]
  dict incr unit_cells $unit
  set area [expr {double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
  dict set unit_area $unit [expr {[count_of $unit_area $unit] + $area}]
}

# Tabulate cells, area and the worst setup slack of each unit, by the
# endpoints it holds
proc write_unit_table {report title} {
  global owners unit_cells unit_area unit_slack unit_worst
  puts "sta: worst slack per unit, $title"
  set unit_slack [dict create]
  set unit_worst [dict create]
  set unit_failing [dict create]
  foreach pin [sta::endpoints] {
    set name [get_full_name $pin]
    set last [string last "/" $name]
    if {$last < 0} {
      set unit "(ports)"
    } else {
      set unit [count_of $owners [string range $name 0 [expr {$last - 1}]]]
      if {$unit eq 0} {
        set unit [unit_of $name]
      }
    }
    set slack [get_property $pin slack_max]
    if {![string is double -strict $slack] || $slack > 1e20} {
      continue
    }
    if {![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit]} {
      dict set unit_slack $unit $slack
      dict set unit_worst $unit $pin
    }
    if {$slack < 0} {
      dict incr unit_failing $unit
    }
  }

  set channel [open $report a]
  puts $channel "\nUnits, $title"
  puts $channel [format "  %-20s %9s %12s %12s %9s" unit cells "area um2" "slack ps" failing]
  foreach unit [lsort [dict keys $unit_cells]] {
    set slack "-"
    if {[dict exists $unit_slack $unit]} {
      set slack [format "%.1f" [dict get $unit_slack $unit]]
    }
    puts $channel [format "  %-20s %9d %12.1f %12s %9d" $unit [dict get $unit_cells $unit] \
      [dict get $unit_area $unit] $slack [count_of $unit_failing $unit]]
  }
  set total_cells 0
  set total_area 0.0
  foreach unit [dict keys $unit_cells] {
    incr total_cells [dict get $unit_cells $unit]
    set total_area [expr {$total_area + [dict get $unit_area $unit]}]
  }
  puts $channel [format "  %-20s %9d %12.1f %12.1f %9d" total $total_cells $total_area \
    [sta::worst_slack -max] [sta::endpoint_violation_count max]]
  if {[dict exists $unit_slack "(ports)"]} {
    puts $channel [format "  %-20s %9s %12s %12.1f %9d" "(ports)" - - \
      [dict get $unit_slack "(ports)"] [count_of $unit_failing "(ports)"]]
  }
  close $channel
}

write_unit_table $report unbuffered

# Buffer rst_n at its port, as placement buffers every port. An input port
# without a driving cell is an ideal driver, so repair_design would leave the
# whole reset net on it.
if {[llength $reset] > 0} {
  insert_buffer -buffer_cell BUFx2_ASAP7_75t_R -net [get_nets rst_n] \
    -buffer_name rst_n_port_buffer -net_name rst_n_buffered
}

# Buffer high-fanout nets and fix slew and capacitance, as the floorplan step does
puts "sta: buffering high-fanout nets"
repair_design

# Time rst_n from here on, as the SDC budgets it
set data_slack [sta::worst_slack -max]
if {[llength $reset] > 0} {
  unset_path_exceptions -from $reset
}

# Write the summary and the ten worst endpoints
puts "sta: writing $report"
report_worst_slack -max -digits 1 >> $report
report_tns -digits 1 >> $report
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1 >> $report

# Add the worst internal path, which port budgets do not affect
set clock_pins [all_registers -clock_pins]
set data_pins [all_registers -data_pins]
if {[llength $clock_pins] > 0 && [llength $data_pins] > 0} {
  puts "sta: worst register to register path"
  report_checks -path_delay max -from $clock_pins -to $data_pins \
    -fields {fanout slew cap} -digits 1 >> $report
}
report_check_types -max_slew -max_capacitance -violators >> $report
write_unit_table $report buffered

# Show the worst path of every failing unit
foreach unit [lsort [dict keys $unit_worst]] {
  if {[dict get $unit_slack $unit] < 0} {
    report_checks -path_delay max -to [dict get $unit_worst $unit] \
      -fields {fanout slew cap} -digits 1 >> $report
  }
}

# List every failing output port, grouped by bus, with the start of its worst path
set channel [open $report a]
puts $channel "\nFailing outputs, buffered"
set port_count [dict create]
set port_slack [dict create]
set port_start [dict create]
foreach path [find_timing_paths -to [all_outputs] -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0] {
  set slack [get_property $path slack]
  if {$slack >= 0} {
    continue
  }
  set group [regsub -all {\[[0-9]+\]} [get_full_name [get_property $path endpoint]] {[*]}]
  dict incr port_count $group
  if {![dict exists $port_slack $group] || $slack < [dict get $port_slack $group]} {
    dict set port_slack $group $slack
    dict set port_start $group [get_full_name [get_property $path startpoint]]
  }
}
if {[dict size $port_count] == 0} {
  puts $channel "  none"
}
foreach group [lsort [dict keys $port_count]] {
  puts $channel [format "  %-32s %6d %9.1f ps  from %s" $group [dict get $port_count $group] \
    [dict get $port_slack $group] [dict get $port_start $group]]
}
close $channel

# Summarize the worst reset paths, to a port and to a register or macro
proc reset_line {channel label paths} {
  if {[llength $paths] == 0} {
    puts $channel [format "  %-34s -" $label]
    return
  }
  set path [lindex $paths 0]
  puts $channel [format "  %-34s %9.1f ps  %s -> %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

set channel [open $report a]
puts $channel "\nReset rst_n, buffered"
puts $channel [format "  %-34s %9.1f ps" "worst setup slack without rst_n" $data_slack]
if {[llength $reset] == 0} {
  puts $channel "  no rst_n port"
} else {
  puts "sta: timing rst_n"
  set inner {}
  foreach pin [sta::endpoints] {
    if {[string first "/" [get_full_name $pin]] >= 0} {
      lappend inner $pin
    }
  }
  set worst {-path_delay max -group_path_count 1 -endpoint_path_count 1}
  set failing 0
  set group_count [dict create]
  set group_slack [dict create]
  foreach path [find_timing_paths -from $reset -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0] {
    set slack [get_property $path slack]
    if {$slack < 0} {
      incr failing
      set group [regsub -all {\[[0-9]+\]} [get_full_name [get_property $path endpoint]] {[*]}]
      dict incr group_count $group
      if {![dict exists $group_slack $group] || $slack < [dict get $group_slack $group]} {
        dict set group_slack $group $slack
      }
    }
  }
  set fanout [llength [get_fanout -from $reset -flat -endpoints_only]]
  puts $channel [format "  %-34s %9d" "endpoints reached from rst_n" $fanout]
  reset_line $channel "worst reset path" [find_timing_paths -from $reset {*}$worst]
  reset_line $channel "worst to a port" [find_timing_paths -from $reset -to [all_outputs] {*}$worst]
  reset_line $channel "worst to a register or macro" \
    [find_timing_paths -from $reset -to $inner {*}$worst]
  puts $channel [format "  %-34s %9d" "failing reset endpoints" $failing]
  foreach group [lsort [dict keys $group_count]] {
    puts $channel [format "    %-32s %9d %9.1f ps" $group [dict get $group_count $group] \
      [dict get $group_slack $group]]
  }
}
close $channel
if {[llength $reset] > 0} {
  report_checks -path_delay max -from $reset -fields {fanout slew cap} -digits 1 >> $report
}
