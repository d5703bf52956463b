# Hingham-SpMM timing constraints, ASAP7 units (ps)

set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# Neighbour clock for the port budgets
# Port delays are taken from clk_io, which stands for the clock at the flops of
# the neighbouring unit. Timed from the ideal clk edge instead, every input that
# feeds a flop would need hold buffers worth this unit's whole clock tree. The
# source latency spans the insertion delay of a unit tree in the layout runs,
# about 60 to 150 ps at the fast corner and 115 to 245 ps at the slow corner.
# SDC latency cannot differ by corner, so the early figure is a short tree at the
# fast corner and the late figure a typical one at the slow corner.
create_clock -name clk_io -period $clk_period
set_clock_latency -source -early 80 [get_clocks clk_io]
set_clock_latency -source -late 180 [get_clocks clk_io]

# Expected insertion delay of this unit's own tree at the slow corner, so that
# port paths timed before clock-tree synthesis see the same budget as after it.
# A propagated clock ignores this figure.
set_clock_latency 180 [get_clocks clk]

# Give each side of the network on chip 30 percent of the period
set io_max [expr {$clk_period * 0.3}]
set io_min 20
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk_io $data_inputs
set_input_delay -min $io_min -clock clk_io $data_inputs
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# The instance strap is static. Unit runs have no such port.
set strap [get_ports -quiet instance_id*]
if {[llength $strap] > 0} {
  set_false_path -from $strap
}
