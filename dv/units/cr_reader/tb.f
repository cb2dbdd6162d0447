-f rtl/common/common.f
rtl/carrier/tnd_cr_pkg.sv
rtl/carrier/tnd_cr_reader.sv
dv/units/cr_reader/tb_cr_reader.sv
