-f rtl/common/common.f
rtl/detector/tnd_uw_pkg.sv
rtl/detector/tnd_uw_front.sv
rtl/detector/tnd_uw_accum.sv
rtl/detector/tnd_uw_search.sv
rtl/detector/tnd_uw_cordic.sv
rtl/detector/tnd_uw_correlator.sv
dv/units/uw_correlator/tb_uw_correlator.sv
