rtl/timing/tnd_timing_recovery.sv
