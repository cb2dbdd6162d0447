dv/tb/tb.vlt
-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/decoder/decoder.f
dv/model/tpc.c
--vpi
dv/tb/tnd_inject.cpp
dv/units/tpc_decoder/tb_tpc_decoder.sv
