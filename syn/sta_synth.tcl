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

# Leave the reset out until it is buffered at placement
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

# Buffer high-fanout nets and fix slew and capacitance, as the floorplan step does
puts "sta: buffering high-fanout nets"
repair_design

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
