UNIT_TOP = ozk_corr_tile
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_corr_lane.sv \
  ozk_corr_tile.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# Each lane is mapped once as its own module, because the flat tile of 64
# lanes does not map in reasonable time.
export SYNTH_HIERARCHICAL = 1
