rtl/egress/tnd_egress.sv
