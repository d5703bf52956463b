# Hingham-SpMM timing constraints, ASAP7 units (ps)

set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# Give each side of the network on chip 30 percent of the period
set io_max [expr {$clk_period * 0.3}]
set io_min 20
set data_inputs [all_inputs -no_clocks]

# Port reference flop
# Port delays are taken from the clock at one flop of this unit, which stands
# for the flops of the neighbouring unit once the top-level tree balances the
# units. Timed from the ideal clock edge instead, every input that feeds a flop
# needs hold buffers worth the whole insertion delay (160 to 290 ps at the slow
# corner), which ran out the resizer's buffer limit in hgm_fault_mgr. A fixed
# virtual clock latency (80 ps early, 180 ps late) left 164 ps of hold there,
# because a pin-limited die has a deeper tree than the latency covers.
set flops [get_cells -quiet -hierarchical -filter "ref_name =~ DFF*"]
set reference {}
if {[llength $flops] > 0} {
  set reference [list -reference_pin [get_pins -of_objects [lindex $flops 0] -filter "name == CLK"]]
}

set_input_delay -max $io_max -clock clk {*}$reference $data_inputs
set_input_delay -min $io_min -clock clk {*}$reference $data_inputs
set_output_delay -max $io_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $io_min -clock clk {*}$reference [all_outputs]

# The instance strap is static. Unit runs have no such port.
set strap [get_ports -quiet instance_id*]
if {[llength $strap] > 0} {
  set_false_path -from $strap
}
