`verilator_config

// line and branch points only in the design; cover properties stay everywhere
coverage_off -file "dv/*"
coverage_off -file "rtl/macros/*"
