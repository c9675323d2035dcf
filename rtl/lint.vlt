`verilator_config

// the package carries the constants of both builds, the register map and the
// testbench, so each build leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/ozk_pkg.sv"

// the FP32 package gives the latencies of every FP unit, and the Small-cell
// build has no solver or correlator to use the multiply-accumulate ones
lint_off -rule UNUSEDPARAM -file "*rtl/ozk_fp_pkg.sv"
