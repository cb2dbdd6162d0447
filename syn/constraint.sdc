
# 480 MHz, units are picoseconds
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# A unit's ports face registers of the neighbouring units on the same clock
# tree, so port delays are taken from the clock pin of one of the unit's own
# flip-flops (the first by name). Its arrival is ideal before the tree is
# built and the propagated insertion delay of each corner afterwards, so input
# hold at the fast corner credits only the fast corner's launch delay.
set reference {}
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  if {[string match */CLK $name] && ($reference eq {} || [string compare $name $first] < 0)} {
    set reference $pin
    set first $name
  }
}

# ports see one third of the period outside the block at most, and at least 20 ps
set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.33}] -clock core_clock -reference_pin $reference $inputs
set_input_delay -min 20 -clock core_clock -reference_pin $reference $inputs
set_output_delay -max [expr {$clk_period * 0.33}] -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min 20 -clock core_clock -reference_pin $reference [all_outputs]
