UNIT_TOP = ozk_ilc
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_word_gearbox.sv \
  ozk_ilc_playback.sv \
  ozk_recip_table.sv \
  ozk_recip.sv \
  ozk_ilc_rsqrt_table.sv \
  ozk_ilc_clip.sv \
  ozk_ilc_gain.sv \
  ozk_ilc_law.sv \
  ozk_ilc_writer.sv \
  ozk_norm_acc.sv \
  ozk_ilc_diverge.sv \
  ozk_ilc_pass.sv \
  ozk_seq_div.sv \
  ozk_ilc_step.sv \
  ozk_ilc.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
