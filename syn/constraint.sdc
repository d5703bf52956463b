# Hingham-SpMM timing constraints, ASAP7 units (ps)

set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# Give each side of the network on chip 30 percent of the period
set io_max [expr {$clk_period * 0.3}]
set io_min 20
set data_inputs [all_inputs -no_clocks]

# Pick the port reference flop
# Port delays are timed from the clock at one flop of the unit, which stands for
# the neighbouring unit's flops once the top-level tree balances the units.
# Timed from the ideal edge, every input-to-flop path of a layout run would need
# hold buffers for the whole insertion delay of its tree. While the clock is
# ideal (make synth, unit timing, placement) the reference flop sees the clock
# at its edge, so the delays are exactly those of an unreferenced constraint.
set flops [get_cells -quiet -hierarchical -filter "ref_name =~ DFF*"]
set reference {}
if {[llength $flops] > 0} {
  set reference [list -reference_pin [get_pins -of_objects [lindex $flops 0] -filter "name == CLK"]]
}

# Budget every port
set_input_delay -max $io_max -clock clk {*}$reference $data_inputs
set_input_delay -min $io_min -clock clk {*}$reference $data_inputs
set_output_delay -max $io_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $io_min -clock clk {*}$reference [all_outputs]

# The instance strap is static. Unit runs have no such port.
set strap [get_ports -quiet instance_id*]
if {[llength $strap] > 0} {
  set_false_path -from $strap
}
