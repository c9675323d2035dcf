# Slip check of the observation unit, timed on its own because the whole unit
# takes over an hour to synthesize. The module has no parameters, and the
# Small-cell build uses it unchanged.
UNIT_TOP = ozk_obs_slip
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_obs_slip.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
