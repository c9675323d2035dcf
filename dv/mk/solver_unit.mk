TESTS += solver_unit

SOLVER_RTL = $(FP_RTL) rtl/ozk_solver_pkg.sv rtl/ozk_ram_sp.sv rtl/ozk_ram_macro.sv \
  rtl/ozk_solver_factor.sv rtl/ozk_solver_substitution.sv \
  rtl/ozk_solver_theta.sv rtl/ozk_solver_check.sv rtl/ozk_solver_seq_factor.sv \
  rtl/ozk_solver_seq_solve.sv rtl/ozk_solver_seq.sv rtl/ozk_solver.sv rtl/ozk_lut_gen.sv
SOLVER_UNIT_DIR := $(BUILD)/solver_unit

.PHONY: test-solver_unit
test-solver_unit:
	@mkdir -p $(SOLVER_UNIT_DIR)
	$(PYTHON) dv/tb/solver/gen_solver_cases.py --out $(SOLVER_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(SOLVER_UNIT_DIR)/obj -I$(SOLVER_UNIT_DIR) \
	  --top-module tb_solver $(SOLVER_RTL) dv/tb/solver/tb_solver.sv -o tb_solver
	@$(call coverage_clear,unit,solver_unit)
	@set -o pipefail; cd $(SOLVER_UNIT_DIR) && timeout 900 ./obj/tb_solver +verilator+seed+3 +verilator+rand+reset+2 \
	  $(call coverage_file,unit,solver_unit,run) | tee run.log
	@$(PYTHON) dv/tb/solver/check_solver.py --dir $(SOLVER_UNIT_DIR)

# Condition estimate and norms of the solves in top-level runs, recorded by a
# module bound into the solver. A measurement for the solver document, not a test.
SOLVER_STORES_DIR := $(BUILD)/solver_stores
SOLVER_STORES_TB := $(SOLVER_STORES_DIR)/obj/Vozk_tb_top
SOLVER_STORES_RUNS := peak_full:identify_peak_full:1000000 peak_backoff:identify_peak_backoff:1000000 \
  linear:identify_linear:600000 clocks:identify_clocks:1200000 narrowband:identify_narrowband:1000000 \
  track_drift:track_drift:1400000

$(SOLVER_STORES_TB): $(RTL_MACRO_F) $(wildcard rtl/*.sv) dv/tb/top/ozk_tb_top.f \
  $(wildcard dv/tb/top/*.sv dv/tb/top/*.svh dv/tb/identify/*.svh dv/tb/plant/*.sv) dv/tb/solver/ozk_tb_solver_stores.sv
	@mkdir -p $(SOLVER_STORES_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(TOP_TB_CFLAGS) --timescale 1ns/1ps -f $(RTL_MACRO_F) -f dv/tb/top/ozk_tb_top.f \
	  dv/tb/solver/ozk_tb_solver_stores.sv --top-module ozk_tb_top -Mdir $(SOLVER_STORES_DIR)/obj -o Vozk_tb_top \
	  $(TOP_TB_SPLIT) > $(SOLVER_STORES_DIR)/build.log 2>&1 || { tail -40 $(SOLVER_STORES_DIR)/build.log; exit 1; }

# a run that fails its own checks still records its solves
.PHONY: solver-stores
solver-stores: $(SOLVER_STORES_TB)
	@for run in $(SOLVER_STORES_RUNS); do \
	  test=$${run%%:*}; rest=$${run#*:}; name=$${rest%%:*}; cycles=$${rest#*:}; \
	  rm -rf $(SOLVER_STORES_DIR)/$$name && mkdir -p $(SOLVER_STORES_DIR)/$$name; \
	  (cd $(SOLVER_STORES_DIR)/$$name && $(abspath $(SOLVER_STORES_TB)) +TEST=$$test +NAME=$$name \
	    +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=$$cycles $(IDENTIFY_RUN_FLAGS) > sim.log 2>&1); \
	  grep -E '^(PASS|FAIL|DONE)' $(SOLVER_STORES_DIR)/$$name/sim.log || echo "$$name: no verdict"; \
	done
	$(PYTHON) dv/tb/solver/solver_stores.py $(foreach run,$(SOLVER_STORES_RUNS),$(SOLVER_STORES_DIR)/$(word 2,$(subst :, ,$(run))))
