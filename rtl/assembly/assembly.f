rtl/assembly/tnd_cw_assembly.sv
