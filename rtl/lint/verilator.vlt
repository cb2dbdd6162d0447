`verilator_config
// package constants are shared by all units and not every unit uses every one
lint_off -rule UNUSEDPARAM -file "*rtl/common/tnd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/tnd_sincos_pkg.sv"
