include $(dir $(lastword $(MAKEFILE_LIST)))../regs/config.mk

# Small-cell build, with the slope window
UNIT_PARAMS = CHAINS 2 BRANCHES 1 ORX_WIDTH 10
