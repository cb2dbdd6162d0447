rtl/buffer/tnd_burst_buffer.sv
