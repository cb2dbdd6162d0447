rtl/carrier/tnd_carrier_recovery.sv
