`verilator_config

// the package carries the constants of both builds, the register map and the
// testbench, so each build leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/ozk_pkg.sv"
