UNIT_TOP = ozk_seq
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_fp_pkg.sv \
  ozk_fp_mul.sv \
  ozk_fp_add.sv \
  ozk_fp_cmp.sv \
  ozk_fp_from_fixed.sv \
  ozk_seq_timer.sv \
  ozk_seq_ilc.sv \
  ozk_seq_trial_ctrl.sv \
  ozk_seq_trial.sv \
  ozk_seq_decide.sv \
  ozk_seq_own.sv \
  ozk_seq_score.sv \
  ozk_seq_job.sv \
  ozk_seq_steps.sv \
  ozk_seq_report.sv \
  ozk_seq.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
