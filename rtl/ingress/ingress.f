rtl/ingress/tnd_agc.sv
rtl/ingress/tnd_ingress_admit.sv
rtl/ingress/tnd_ingress.sv
