rtl/decoder/tnd_tpc_decoder.sv
