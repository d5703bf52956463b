# Hingham-SpMM timing constraints, ASAP7 units (ps)

set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# Give each side of the network on chip 30 percent of the period
set io_max [expr {$clk_period * 0.3}]
set io_min 20
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The instance strap is static. Unit runs have no such port.
set strap [get_ports -quiet instance_id*]
if {[llength $strap] > 0} {
  set_false_path -from $strap
}
