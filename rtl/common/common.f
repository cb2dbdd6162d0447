rtl/common/tnd_pkg.sv
rtl/common/tnd_sincos_pkg.sv
rtl/common/tnd_tmr_copy.sv
rtl/common/tnd_tmr_reg.sv
rtl/common/tnd_secded_enc.sv
rtl/common/tnd_secded_dec.sv
rtl/common/tnd_secded_mark.sv
rtl/common/tnd_spram.sv
rtl/common/tnd_rf2p.sv
rtl/common/tnd_ctx_ram.sv
rtl/common/tnd_fifo.sv
rtl/common/tnd_ecc_fifo.sv
rtl/common/tnd_tmr_fifo.sv
rtl/common/tnd_scrub_visit.sv
rtl/common/tnd_scrub_visit_reg.sv
rtl/common/tnd_clear_walk.sv
rtl/common/tnd_sincos.sv
