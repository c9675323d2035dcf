// test list, in name order: the file that holds a test, then its name and call

`include "ozk_tb_test_bypass.svh"
`OZK_TB_TEST("bypass", test_bypass())

`include "ozk_tb_test_peak_limit.svh"
`OZK_TB_TEST("peak_limit", test_peak_limit())

`include "ozk_tb_test_plant.svh"
`OZK_TB_TEST("plant", test_plant())

`include "ozk_tb_test_regs.svh"
`OZK_TB_TEST("regs", test_regs())

`include "ozk_tb_test_reset.svh"
`OZK_TB_TEST("reset", test_reset())

// Macro only
`ifndef OZK_TB_SMALL

`include "ozk_tb_identify_tests.svh"
`include "ozk_tb_closed_loop.svh"
`OZK_TB_TEST("abort", test_abort())
`OZK_TB_TEST("average", test_average())
`OZK_TB_TEST("bitexact", test_bitexact())
`OZK_TB_TEST("clocks", test_clocks())
`OZK_TB_TEST("diverge", test_diverge())
`OZK_TB_TEST("gain", test_identify(1'b1))
`OZK_TB_TEST("linear", test_identify(1'b0))

`include "ozk_tb_test_monitor_delay.svh"
`OZK_TB_TEST("monitor_delay", test_monitor_delay())

`include "ozk_tb_test_monitor_spread.svh"
`OZK_TB_TEST("monitor_spread", test_monitor_spread())

`include "ozk_tb_test_reset_phases.svh"
`OZK_TB_TEST("reset_phases", test_reset_phases())

`OZK_TB_TEST("rollback", test_rollback())
`OZK_TB_TEST("selection", test_selection())

`include "ozk_tb_test_track_drift.svh"
`OZK_TB_TEST("track_drift", test_track_drift(1.0))
`OZK_TB_TEST("track_drift_gain2", test_track_drift(2.0))

`endif
