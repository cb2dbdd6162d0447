rtl/notch/tnd_notch_bank.sv
