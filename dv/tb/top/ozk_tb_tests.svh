// test list, in name order: the file that holds a test, then its name and call

`include "ozk_tb_test_auto_gain.svh"

`include "ozk_tb_test_bypass.svh"
`OZK_TB_TEST("bypass", test_bypass())

`include "ozk_tb_test_diverge_floor.svh"
`OZK_TB_TEST("diverge_floor", test_diverge_floor(1024))
`OZK_TB_TEST("diverge_floor8192", test_diverge_floor(8192))

`include "ozk_tb_test_diverge_slow.svh"

`include "ozk_tb_test_errors.svh"
`OZK_TB_TEST("errors", test_errors())

`include "ozk_tb_test_irq.svh"
`OZK_TB_TEST("irq", test_irq())

`include "ozk_tb_test_job_result.svh"
`OZK_TB_TEST("job_result", test_job_result())

`include "ozk_tb_test_meet.svh"
`OZK_TB_TEST("meet", test_meet())

`include "ozk_tb_test_peak_limit.svh"
`OZK_TB_TEST("peak_limit", test_peak_limit())

`include "ozk_tb_test_plant.svh"
`OZK_TB_TEST("plant", test_plant())

`include "ozk_tb_test_realign.svh"

`include "ozk_tb_test_ref_chain.svh"

`include "ozk_tb_test_regs.svh"
`OZK_TB_TEST("regs", test_regs())

`include "ozk_tb_test_reset.svh"
`OZK_TB_TEST("reset", test_reset())

`include "ozk_tb_test_slip_comb.svh"

`include "ozk_tb_test_slip_fail.svh"

// Small-cell only
`ifdef OZK_TB_SMALL

`include "ozk_tb_test_small_abort.svh"
`OZK_TB_TEST("small_abort", test_small_abort())

`OZK_TB_TEST("small_auto_gain", test_auto_gain())

`include "ozk_tb_test_small_corners.svh"
`OZK_TB_TEST("small_abort_phases", test_small_abort_phases())
`OZK_TB_TEST("small_corners", test_small_corners())

`OZK_TB_TEST("small_diverge_slow", test_diverge_slow(2.2))

`include "ozk_tb_test_small_gap.svh"
`OZK_TB_TEST("small_gap", test_small_gap())

`include "ozk_tb_test_small_identify.svh"
`OZK_TB_TEST("small_identify", test_small_identify())

`include "ozk_tb_test_small_load.svh"
`OZK_TB_TEST("small_load", test_small_load())

`include "ozk_tb_test_small_low_drive.svh"
`OZK_TB_TEST("small_low_drive", test_small_low_drive())

`include "ozk_tb_test_small_out_of_window.svh"
`OZK_TB_TEST("small_out_of_window", test_small_out_of_window())

`include "ozk_tb_test_small_phases.svh"
`OZK_TB_TEST("small_phases", test_small_phases())

`OZK_TB_TEST("small_realign", test_realign())
`OZK_TB_TEST("small_ref_chain", test_ref_chain())

`include "ozk_tb_test_small_pivot.svh"
`OZK_TB_TEST("small_pivot", test_small_pivot())

`include "ozk_tb_test_small_rollback.svh"
`OZK_TB_TEST("small_rollback", test_small_rollback())

`OZK_TB_TEST("small_slip_comb", test_slip_comb())
`OZK_TB_TEST("small_slip_fail", test_slip_fail())

`include "ozk_tb_test_slip_tone.svh"
`OZK_TB_TEST("small_slip_tone", test_slip_tone())

`include "ozk_tb_test_small_slope.svh"
`OZK_TB_TEST("small_slope", test_small_slope())

`include "ozk_tb_test_small_swaps.svh"
`OZK_TB_TEST("small_swaps", test_small_swaps())

`include "ozk_tb_test_small_track.svh"
`OZK_TB_TEST("small_track", test_small_track())

`include "ozk_tb_align_tasks.svh"
`include "ozk_tb_test_align_carrier.svh"
`OZK_TB_TEST("small_align_carrier", test_align_carrier("align_tones_100", 24, 3))

`endif

// Macro only
`ifndef OZK_TB_SMALL

`include "ozk_tb_align_tasks.svh"
`include "ozk_tb_identify_tests.svh"
`include "ozk_tb_closed_loop.svh"
`OZK_TB_TEST("abort", test_abort())

`include "ozk_tb_test_abort_phases.svh"
`OZK_TB_TEST("abort_phases", test_abort_phases())

`include "ozk_tb_test_abort_armed.svh"
`OZK_TB_TEST("abort_armed", test_abort_armed())

`OZK_TB_TEST("auto_gain", test_auto_gain())
`OZK_TB_TEST("average", test_average())
`OZK_TB_TEST("bitexact", test_bitexact())

`include "ozk_tb_test_blanking.svh"
`OZK_TB_TEST("blanking", test_blanking())

`OZK_TB_TEST("clocks", test_clocks())
`OZK_TB_TEST("diverge", test_diverge())
`OZK_TB_TEST("diverge_slow", test_diverge_slow(2.5))

`include "ozk_tb_test_enable_hold.svh"
`OZK_TB_TEST("enable_hold", test_enable_hold())

`OZK_TB_TEST("gain", test_identify(1'b1))

`include "ozk_tb_test_job_errors.svh"
`OZK_TB_TEST("job_errors", test_job_errors())

`OZK_TB_TEST("linear", test_identify(1'b0))

`include "ozk_tb_test_narrowband.svh"
`OZK_TB_TEST("narrowband", test_narrowband())

`include "ozk_tb_test_overrange.svh"
`OZK_TB_TEST("overrange", test_overrange())

`include "ozk_tb_test_live_slip.svh"
`OZK_TB_TEST("live_slip", test_live_slip())

`include "ozk_tb_test_low_drive.svh"
`OZK_TB_TEST("low_drive", test_low_drive())

`include "ozk_tb_test_lut_load_track.svh"
`OZK_TB_TEST("lut_load_track", test_lut_load_track())

`OZK_TB_TEST("realign", test_realign())
`OZK_TB_TEST("ref_chain", test_ref_chain())

`include "ozk_tb_test_pivot.svh"
`OZK_TB_TEST("pivot", test_pivot())

`include "ozk_tb_test_reidentify_baseline.svh"
`OZK_TB_TEST("reidentify_baseline", test_reidentify_baseline())

`include "ozk_tb_test_modes.svh"
`OZK_TB_TEST("modes", test_modes())

`include "ozk_tb_test_monitor_delay.svh"
`OZK_TB_TEST("monitor_delay", test_monitor_delay())

`include "ozk_tb_test_monitor_spread.svh"
`OZK_TB_TEST("monitor_spread", test_monitor_spread())

`include "ozk_tb_test_reset_phases.svh"
`OZK_TB_TEST("reset_phases", test_reset_phases())

`OZK_TB_TEST("rollback", test_rollback())
`OZK_TB_TEST("selection", test_selection())

`include "ozk_tb_test_align_loop.svh"
`OZK_TB_TEST("align_loop20", test_align_loop(20.0, 6))
`OZK_TB_TEST("align_loop40", test_align_loop(40.0, 3))

`include "ozk_tb_test_align_sweep.svh"
`OZK_TB_TEST("align_sweep", test_align_sweep())

`include "ozk_tb_test_align_carrier.svh"
`OZK_TB_TEST("align_carrier", test_align_carrier("align_tones_100", 24, 3))
`OZK_TB_TEST("align_narrow", test_align_carrier("align_tones_40", 12, 2))

`include "ozk_tb_test_auto_step.svh"
`OZK_TB_TEST("auto_step", test_auto_step())

`include "ozk_tb_test_noise_gain.svh"
`OZK_TB_TEST("noise_gain", test_noise_gain())

`include "ozk_tb_test_column_scale.svh"
`OZK_TB_TEST("peak_backoff", test_column_scale(20.0))
`OZK_TB_TEST("peak_full", test_column_scale(0.0))

`include "ozk_tb_test_step_bound.svh"
`OZK_TB_TEST("step_bound", test_step_bound())

`include "ozk_tb_test_slip.svh"
`OZK_TB_TEST("slip", test_slip())

`OZK_TB_TEST("slip_comb", test_slip_comb())
`OZK_TB_TEST("slip_fail", test_slip_fail())

`include "ozk_tb_test_slip_half.svh"
`OZK_TB_TEST("slip_half48", test_slip_half(0.48))
`OZK_TB_TEST("slip_half50", test_slip_half(0.50))

`include "ozk_tb_test_slip_tone.svh"
`OZK_TB_TEST("slip_tone", test_slip_tone())

`include "ozk_tb_test_swap_strobe.svh"
`OZK_TB_TEST("swap_strobe", test_swap_strobe())

`include "ozk_tb_test_track_noisy.svh"
`OZK_TB_TEST("track_noisy", test_track_noisy())

`include "ozk_tb_test_track_drift.svh"
`OZK_TB_TEST("track_drift", test_track_drift(1.0))
`OZK_TB_TEST("track_drift_gain2", test_track_drift(2.0))

`include "ozk_tb_test_track_snr.svh"
`OZK_TB_TEST("track_drift_snr40", test_track_snr(40.0))

`include "ozk_tb_test_track_timeout.svh"
`OZK_TB_TEST("track_timeout", test_track_timeout())

`include "ozk_tb_test_verify_limits.svh"
`OZK_TB_TEST("verify_limits", test_verify_limits())

`endif
