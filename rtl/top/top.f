rtl/top/tnd_top.sv
