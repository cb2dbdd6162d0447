rtl/detector/tnd_seq_pkg.sv
rtl/detector/tnd_burst_geometry.sv
rtl/detector/tnd_plan_store.sv
rtl/detector/tnd_staging_ring.sv
rtl/detector/tnd_seq_walk.sv
rtl/detector/tnd_seq_ctx_c.sv
rtl/detector/tnd_seq_capture.sv
rtl/detector/tnd_seq_sweep.sv
rtl/detector/tnd_seq_side.sv
rtl/detector/tnd_sequencer.sv
rtl/detector/tnd_uw_pkg.sv
rtl/detector/tnd_uw_front.sv
rtl/detector/tnd_uw_accum.sv
rtl/detector/tnd_uw_search.sv
rtl/detector/tnd_uw_cordic.sv
rtl/detector/tnd_uw_correlator.sv
rtl/detector/tnd_burst_detector.sv
