UNIT_TOP = ozk_corr_tile
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_corr_lane.sv \
  ozk_corr_tile.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# operand buses and read-back of the tile, with the lanes timed in corr_lane
export SYNTH_BLACKBOXES = ozk_corr_lane
