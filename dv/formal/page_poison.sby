[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang tnd_pkg.sv tnd_buffer_pkg.sv tnd_tmr_copy.sv tnd_tmr_reg.sv secded_model.sv tnd_fifo.sv tnd_ecc_fifo.sv tnd_spram.sv link_ram_model.sv tnd_page_prefetch.sv tnd_link_queues.sv tnd_page_alloc.sv page_poison_check.sv --top page_poison_check
prep -top page_poison_check

[files]
../../rtl/common/tnd_pkg.sv
../../rtl/buffer/tnd_buffer_pkg.sv
../../rtl/common/tnd_tmr_copy.sv
../../rtl/common/tnd_tmr_reg.sv
secded_model.sv
../../rtl/common/tnd_fifo.sv
../../rtl/common/tnd_ecc_fifo.sv
../../rtl/common/tnd_spram.sv
link_ram_model.sv
../../rtl/buffer/tnd_page_prefetch.sv
../../rtl/buffer/tnd_link_queues.sv
../../rtl/buffer/tnd_page_alloc.sv
page_poison_check.sv
