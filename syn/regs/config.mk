UNIT_TOP = ozk_regs
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_err_log.sv \
  ozk_regs_chain.sv \
  ozk_regs_window.sv \
  ozk_regs_global.sv \
  ozk_regs.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
