
# 480 MHz, units are picoseconds
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# A unit's ports face registers of the neighbouring units on the same clock tree,
# so they are timed against a virtual clock that carries the tree's insertion
# delay as source latency. The real clock carries the same figure as ideal
# latency until its tree is built. Without it, every input path of a unit laid
# out alone needed about 200 ps of hold repair.
set tree_latency 185
create_clock -name io_clock -period $clk_period
set_clock_latency -source $tree_latency [get_clocks io_clock]
set_clock_latency $tree_latency [get_clocks core_clock]
set_clock_uncertainty 50 [get_clocks io_clock]

# ports see one third of the period outside the block at most, and at least 20 ps
set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.33}] -clock io_clock $inputs
set_input_delay -min 20 -clock io_clock $inputs
set_output_delay -max [expr {$clk_period * 0.33}] -clock io_clock [all_outputs]
set_output_delay -min 20 -clock io_clock [all_outputs]
