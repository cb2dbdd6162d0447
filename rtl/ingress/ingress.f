rtl/ingress/tnd_ingress.sv
