UNIT_TOP = ozk_capture_mem
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_ram_macro.sv \
  ozk_ram_sp.sv \
  ozk_capture_mem.sv
RAM_MACROS = fakeram7_256x256 fakeram7_256x32

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
