-f rtl/common/common.f
rtl/detector/tnd_seq_pkg.sv
rtl/detector/tnd_seq_ctx_c.sv
dv/units/seq_ctx_c/tb_seq_ctx_c.sv
