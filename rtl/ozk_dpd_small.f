rtl/ozk_pkg.sv
rtl/ozk_fp_pkg.sv
rtl/ozk_farrow_pkg.sv
rtl/ozk_ram_macro.sv
rtl/ozk_ram_sp.sv
rtl/ozk_cordic_mag.sv
rtl/ozk_tap_line.sv
rtl/ozk_lut_branch.sv
rtl/ozk_adder_tree.sv
rtl/ozk_peak_limiter.sv
rtl/ozk_select_ctrl.sv
rtl/ozk_actuator.sv
rtl/ozk_bank_mgr.sv
rtl/ozk_err_log.sv
rtl/ozk_regs_chain.sv
rtl/ozk_regs_window.sv
rtl/ozk_regs_global.sv
rtl/ozk_regs.sv
rtl/ozk_capture_mem.sv
rtl/ozk_word_pack.sv
rtl/ozk_obs_steer.sv
rtl/ozk_obs_capture.sv
rtl/ozk_obs_blank.sv
rtl/ozk_obs_reader.sv
rtl/ozk_farrow.sv
rtl/ozk_obs_gain.sv
rtl/ozk_obs_cond.sv
rtl/ozk_obs_slip.sv
rtl/ozk_obs_search_stream.sv
rtl/ozk_obs_search.sv
rtl/ozk_obs_accumulator.sv
rtl/ozk_obs_gain_est.sv
rtl/ozk_obs_refine.sv
rtl/ozk_observation.sv
rtl/ozk_word_gearbox.sv
rtl/ozk_ilc_playback.sv
rtl/ozk_recip_table.sv
rtl/ozk_recip.sv
rtl/ozk_ilc_rsqrt_table.sv
rtl/ozk_ilc_clip.sv
rtl/ozk_ilc_gain.sv
rtl/ozk_ilc_law.sv
rtl/ozk_ilc_writer.sv
rtl/ozk_norm_acc.sv
rtl/ozk_ilc_diverge.sv
rtl/ozk_ilc_pass.sv
rtl/ozk_seq_div.sv
rtl/ozk_ilc_step.sv
rtl/ozk_ilc.sv
rtl/ozk_fp_add.sv
rtl/ozk_fp_mul.sv
rtl/ozk_fp_cmp.sv
rtl/ozk_fp_rsqrt_seed.sv
rtl/ozk_fp_rsqrt.sv
rtl/ozk_fp_from_fixed.sv
rtl/ozk_fp_to_fixed.sv
rtl/ozk_bin_fetch.sv
rtl/ozk_bin_acc.sv
rtl/ozk_bin_node.sv
rtl/ozk_bin_fit.sv
rtl/ozk_bin_slope.sv
rtl/ozk_seq_timer.sv
rtl/ozk_seq_ilc.sv
rtl/ozk_seq_trial_ctrl.sv
rtl/ozk_seq_trial.sv
rtl/ozk_seq_score.sv
rtl/ozk_seq_own.sv
rtl/ozk_seq_decide.sv
rtl/ozk_seq_job.sv
rtl/ozk_seq_steps.sv
rtl/ozk_seq_report.sv
rtl/ozk_seq.sv
rtl/ozk_dpd.sv
rtl/ozk_dpd_small.sv
