[tasks]
bmc three
cover three
return two
return_cover two

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 16
return: mode bmc
return: depth 19
return_cover: mode cover
return_cover: depth 18

[engines]
bmc: abc bmc3
cover: smtbmc boolector
return: abc bmc3
return_cover: smtbmc boolector

[script]
three: read_slang tnd_pkg.sv tnd_buffer_pkg.sv tnd_tmr_copy.sv tnd_tmr_reg.sv secded_model.sv tnd_fifo.sv tnd_ecc_fifo.sv tnd_spram.sv link_ram_model.sv tnd_page_prefetch.sv tnd_link_queues.sv tnd_page_alloc.sv page_alloc_check.sv --top page_alloc_check
two: read_slang tnd_pkg.sv tnd_buffer_pkg.sv tnd_tmr_copy.sv tnd_tmr_reg.sv secded_model.sv tnd_fifo.sv tnd_ecc_fifo.sv tnd_spram.sv link_ram_model.sv tnd_page_prefetch.sv tnd_link_queues.sv tnd_page_alloc.sv page_alloc_check.sv --top page_alloc_check -G PAGES=2 -G RETURN_WAIT=8
prep -top page_alloc_check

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
page_alloc_check.sv
