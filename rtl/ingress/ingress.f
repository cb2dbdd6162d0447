rtl/ingress/tnd_agc.sv
rtl/ingress/tnd_ingress.sv
