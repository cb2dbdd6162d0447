`verilator_config
// a module linted alone leaves constants of packages it does not import unused;
// the lint of tnd_top checks every package's constants
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"
