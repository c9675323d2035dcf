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

# The tile holds 64 lanes and is timed on its own (corr_tile_shell, corr_lane),
# so here it is a black box and only the shell around it is mapped.
export SYNTH_BLACKBOXES = ozk_corr_tile
