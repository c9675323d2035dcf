include $(dir $(lastword $(MAKEFILE_LIST)))../seq/config.mk

# Small-cell build
UNIT_PARAMS = CHAINS 2
