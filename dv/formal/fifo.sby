[tasks]
depth4
depth5_out_reg

[options]
mode prove
depth4: depth 10
depth5_out_reg: depth 10

[engines]
smtbmc yices

[script]
depth4: read_slang -D FORMAL tnd_tmr_copy.sv tnd_tmr_reg.sv tnd_fifo.sv fifo_check.sv --top fifo_check -G DEPTH=4
depth5_out_reg: read_slang -D FORMAL tnd_tmr_copy.sv tnd_tmr_reg.sv tnd_fifo.sv fifo_check.sv --top fifo_check -G DEPTH=5 -G OUT_REG=1'b1
prep -top fifo_check

[files]
../../rtl/common/tnd_tmr_copy.sv
../../rtl/common/tnd_tmr_reg.sv
../../rtl/common/tnd_fifo.sv
fifo_check.sv
