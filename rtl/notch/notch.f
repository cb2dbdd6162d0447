rtl/notch/tnd_notch_pkg.sv
rtl/notch/tnd_notch_zero.sv
rtl/notch/tnd_notch_adapt.sv
rtl/notch/tnd_notch_power.sv
rtl/notch/tnd_notch_prep.sv
rtl/notch/tnd_notch_engage.sv
rtl/notch/tnd_notch_bank.sv
