rtl/decoder/tnd_tpc_pkg.sv
rtl/decoder/tnd_siso.sv
rtl/decoder/tnd_tpc_ctrl.sv
rtl/decoder/tnd_tpc_seq.sv
rtl/decoder/tnd_tpc_stop.sv
rtl/decoder/tnd_tpc_decoder.sv
