rtl/assembly/tnd_cw_llr_mem.sv
rtl/assembly/tnd_cw_assembly.sv
