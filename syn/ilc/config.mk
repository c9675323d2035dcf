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

# The square-root seed table (256 x 17 bits) is a constant case statement that
# Yosys collects as a ROM and then maps to gates. The limit is raised to the
# size of that table and no further.
export SYNTH_MEMORY_MAX_BITS = 4352
