UNIT_TOP = ozk_corr_lane
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_corr_lane.sv
UNIT_PARAMS = B_W 18

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
