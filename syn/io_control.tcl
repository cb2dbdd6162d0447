# the APB read path runs from the bus inputs to o_prdata in one cycle, so every
# APB pin is kept on one edge next to the register file
set apb {}
foreach pattern {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* o_pready o_prdata* o_pslverr} {
  foreach port [get_ports $pattern] {
    lappend apb [get_full_name $port]
  }
}
set_io_pin_constraint -pin_names $apb -region left:*
