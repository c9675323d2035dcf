UNIT_TOP = ozk_correlator
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_fp_pkg.sv \
  ozk_cordic_mag.sv \
  ozk_fp_from_fixed.sv \
  ozk_corr_reader.sv \
  ozk_corr_basis.sv \
  ozk_corr_scale.sv \
  ozk_corr_lane.sv \
  ozk_corr_tile.sv \
  ozk_correlator.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The tile of 64 lanes is synthesized on its own (corr_tile), so here it is a
# black box timed by the model that run leaves.
export SYNTH_BLACKBOXES = ozk_corr_tile
MODEL_UNITS = corr_tile
