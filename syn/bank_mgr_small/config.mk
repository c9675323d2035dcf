include $(dir $(lastword $(MAKEFILE_LIST)))../bank_mgr/config.mk

# Small-cell build
UNIT_PARAMS = CHAINS 2 BRANCHES 1
