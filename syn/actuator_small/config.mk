include $(dir $(lastword $(MAKEFILE_LIST)))../actuator/config.mk

# Small-cell build, one memoryless branch
UNIT_PARAMS = BRANCHES 1
