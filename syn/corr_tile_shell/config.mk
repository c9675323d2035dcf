UNIT_TOP = ozk_corr_tile
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_corr_lane.sv \
  ozk_corr_tile.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# Operand buses and read-back of the tile, with each lane timed by the model
# of corr_lane. Its wide shape stands for the narrow lanes as well.
export SYNTH_BLACKBOXES = ozk_corr_lane
MODEL_UNITS = corr_lane
