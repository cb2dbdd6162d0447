rtl/demapper/tnd_demapper.sv
