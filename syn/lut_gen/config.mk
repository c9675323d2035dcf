UNIT_TOP = ozk_lut_gen
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_fp_pkg.sv \
  ozk_fp_add.sv \
  ozk_fp_mul.sv \
  ozk_fp_from_fixed.sv \
  ozk_fp_to_fixed.sv \
  ozk_lut_gen.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
