rtl/timing/tnd_tr_pkg.sv
rtl/timing/tnd_tr_delay_pkg.sv
rtl/timing/tnd_farrow.sv
rtl/timing/tnd_gardner.sv
rtl/timing/tnd_bias_table.sv
rtl/timing/tnd_tr_start.sv
rtl/timing/tnd_tr_datapath.sv
rtl/timing/tnd_tr_lane_ctrl.sv
rtl/timing/tnd_timing_recovery.sv
