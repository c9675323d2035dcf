# The slip check is timed alone, because the whole observation unit takes
# over an hour. It has no parameters, so this run stands for both builds.
UNIT_TOP = ozk_obs_slip
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_obs_slip.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
