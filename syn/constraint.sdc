
# 480 MHz, units are picoseconds
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# ports see one third of the period outside the block at most, and at least 20 ps
set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.33}] -clock core_clock $inputs
set_input_delay -min 20 -clock core_clock $inputs
set_output_delay -max [expr {$clk_period * 0.33}] -clock core_clock [all_outputs]
set_output_delay -min 20 -clock core_clock [all_outputs]
