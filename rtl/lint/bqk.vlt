`verilator_config

// The package holds the constants of both builds and of the register
// header, and each build reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/bqk_pkg.sv"
