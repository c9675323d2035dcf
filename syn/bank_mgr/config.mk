UNIT_TOP = ozk_bank_mgr
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_ram_macro.sv \
  ozk_ram_sp.sv \
  ozk_bank_mgr.sv
RAM_MACROS = fakeram7_256x32

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
