-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/buffer/buffer.f
dv/units/burst_buffer/tb_burst_buffer.sv
