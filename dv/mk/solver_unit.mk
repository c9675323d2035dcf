TESTS += solver_unit

SOLVER_RTL = $(FP_RTL) rtl/ozk_solver_pkg.sv rtl/ozk_ram_sp.sv rtl/ozk_ram_macro.sv \
  rtl/ozk_solver_factor.sv rtl/ozk_solver_substitution.sv \
  rtl/ozk_solver_theta.sv rtl/ozk_solver_check.sv rtl/ozk_solver_seq.sv rtl/ozk_solver.sv rtl/ozk_lut_gen.sv
SOLVER_UNIT_DIR := $(BUILD)/solver_unit

.PHONY: test-solver_unit
test-solver_unit:
	@mkdir -p $(SOLVER_UNIT_DIR)
	$(PYTHON) dv/tb/solver/gen_solver_cases.py --out $(SOLVER_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(SOLVER_UNIT_DIR)/obj -I$(SOLVER_UNIT_DIR) \
	  --top-module tb_solver $(SOLVER_RTL) dv/tb/solver/tb_solver.sv -o tb_solver
	@set -o pipefail; cd $(SOLVER_UNIT_DIR) && timeout 900 ./obj/tb_solver +verilator+seed+3 | tee run.log
	@$(PYTHON) dv/tb/solver/check_solver.py --dir $(SOLVER_UNIT_DIR)
