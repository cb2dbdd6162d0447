rtl/control/tnd_apb_slave.sv
rtl/control/tnd_control.sv
rtl/control/tnd_ctrl_regs.sv
rtl/control/tnd_ctrl_tables.sv
rtl/control/tnd_scrubber.sv
