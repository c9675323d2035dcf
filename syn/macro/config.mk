UNIT_TOP = ozk_dpd_macro
UNIT_SOURCES = $(patsubst rtl/%,%,$(shell cat $(OZK_ROOT)/rtl/ozk_dpd_macro.f))

# read by slang inside the black boxes, though only the units map them
RAM_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_128x64

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# Every unit is synthesized alone and stands here as a black box timed by its
# model, because one Yosys run of the whole build ran out of memory.
export SYNTH_BLACKBOXES = ozk_actuator ozk_observation ozk_ilc ozk_correlator ozk_solver \
  ozk_lut_gen ozk_bank_mgr ozk_seq ozk_regs
MODEL_UNITS = actuator observation ilc correlator solver lut_gen bank_mgr seq regs
