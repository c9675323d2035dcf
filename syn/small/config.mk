UNIT_TOP = ozk_dpd_small
UNIT_SOURCES = $(patsubst rtl/%,%,$(shell cat $(OZK_ROOT)/rtl/ozk_dpd_small.f))

# read by slang inside the black boxes, though only the units map them
RAM_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_64x256

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# Every unit is synthesized alone with the Small-cell parameters and stands
# here as a black box timed by its model, as in the Macro build.
export SYNTH_BLACKBOXES = ozk_actuator ozk_observation ozk_ilc ozk_bin_fit ozk_bin_slope \
  ozk_bank_mgr ozk_seq ozk_regs
MODEL_UNITS = actuator_small observation_small ilc bin_fit bin_slope bank_mgr_small seq_small regs_small
