rtl/control/tnd_control.sv
