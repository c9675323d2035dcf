UNIT_TOP = ozk_bin_fit
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_fp_pkg.sv \
  ozk_ram_macro.sv \
  ozk_ram_sp.sv \
  ozk_cordic_mag.sv \
  ozk_seq_div.sv \
  ozk_fp_to_fixed.sv \
  ozk_bin_acc.sv \
  ozk_bin_fetch.sv \
  ozk_bin_fit.sv \
  ozk_bin_node.sv
RAM_MACROS = fakeram7_64x256

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
