rtl/egress/tnd_eg_pkg.sv
rtl/egress/tnd_crc32.sv
rtl/egress/tnd_payload_fifo.sv
rtl/egress/tnd_eg_front.sv
rtl/egress/tnd_eg_back.sv
rtl/egress/tnd_egress.sv
