[tasks]
depth3
depth4

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
depth3: read_slang -D FORMAL tnd_tmr_copy.sv tnd_tmr_reg.sv tnd_tmr_fifo.sv --top tnd_tmr_fifo -G WIDTH=4 -G DEPTH=3
depth4: read_slang -D FORMAL tnd_tmr_copy.sv tnd_tmr_reg.sv tnd_tmr_fifo.sv --top tnd_tmr_fifo -G WIDTH=4 -G DEPTH=4
prep -top tnd_tmr_fifo

[files]
../../rtl/common/tnd_tmr_copy.sv
../../rtl/common/tnd_tmr_reg.sv
../../rtl/common/tnd_tmr_fifo.sv
