rtl/carrier/tnd_cr_pkg.sv
rtl/carrier/tnd_cr_cordic.sv
rtl/carrier/tnd_cr_datapath.sv
rtl/carrier/tnd_cr_reader.sv
rtl/carrier/tnd_cr_noise.sv
rtl/carrier/tnd_cr_output.sv
rtl/carrier/tnd_cr_uw_store.sv
rtl/carrier/tnd_carrier_recovery.sv
