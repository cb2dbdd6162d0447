-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/decoder/decoder.f
dv/model/tpc.c
dv/units/tpc_decoder/tb_tpc_decoder.sv
