UNIT_TOP = ozk_bin_slope
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_ram_macro.sv \
  ozk_ram_sp.sv \
  ozk_bin_slope.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
