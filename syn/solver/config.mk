UNIT_TOP = ozk_solver
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_fp_pkg.sv \
  ozk_solver_pkg.sv \
  ozk_ram_macro.sv \
  ozk_ram_sp.sv \
  ozk_fp_add.sv \
  ozk_fp_mul.sv \
  ozk_fp_cmp.sv \
  ozk_fp_cmac.sv \
  ozk_fp_rsqrt_seed.sv \
  ozk_fp_rsqrt.sv \
  ozk_solver_factor.sv \
  ozk_solver_substitution.sv \
  ozk_solver_check.sv \
  ozk_solver_theta.sv \
  ozk_solver_seq_factor.sv \
  ozk_solver_seq_solve.sv \
  ozk_solver_seq.sv \
  ozk_solver.sv
RAM_MACROS = fakeram7_128x64

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
