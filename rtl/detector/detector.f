rtl/detector/tnd_burst_detector.sv
