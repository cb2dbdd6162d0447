[tasks]
bit
word

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
bit: read_slang -D FORMAL tnd_tmr_copy.sv tnd_tmr_reg.sv --top tnd_tmr_reg -G WIDTH=1 -G RESET_VALUE=1'b1
word: read_slang -D FORMAL tnd_tmr_copy.sv tnd_tmr_reg.sv --top tnd_tmr_reg -G WIDTH=16 -G RESET_VALUE=16'h5a3c
prep -top tnd_tmr_reg

[files]
../../rtl/common/tnd_tmr_copy.sv
../../rtl/common/tnd_tmr_reg.sv
