include $(dir $(lastword $(MAKEFILE_LIST)))../observation/config.mk

# Small-cell build, two chains. The ORx samples reach the unit already
# widened to the 14-bit format, so the 10-bit port changes nothing here.
UNIT_PARAMS = CHAINS 2
