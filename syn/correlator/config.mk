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

# The tile is a black box here, timed by the model of corr_tile_shell. The
# tile of 64 lanes does not map flat in reasonable time.
export SYNTH_BLACKBOXES = ozk_corr_tile
MODEL_UNITS = corr_tile_shell
