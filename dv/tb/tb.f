-f rtl/tnd.f
-f rtl/macros/macros_sim.f
+incdir+dv/tb
--timescale 1ns/1ps
--vpi
dv/tb/tnd_tb_pkg.sv
dv/tb/tnd_apb_bfm.sv
dv/tb/tnd_chan_bfm.sv
dv/tb/tnd_timing_bfm.sv
dv/tb/tnd_switch_bfm.sv
dv/tb/tnd_scoreboard.sv
dv/tb/tnd_model_mon.sv
dv/tb/tnd_cover.sv
dv/tb/tb_top.sv
dv/tb/tnd_inject.cpp
