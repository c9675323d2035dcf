TESTS += bin_fit_unit

BIN_FIT_RTL = rtl/ozk_pkg.sv rtl/ozk_fp_pkg.sv rtl/ozk_ram_macro.sv rtl/ozk_ram_sp.sv \
  rtl/ozk_cordic_mag.sv rtl/ozk_seq_div.sv rtl/ozk_fp_to_fixed.sv rtl/ozk_bin_fetch.sv \
  rtl/ozk_bin_acc.sv rtl/ozk_bin_node.sv rtl/ozk_bin_fit.sv rtl/ozk_bin_slope.sv
BIN_FIT_UNIT_DIR := $(BUILD)/bin_fit_unit

.PHONY: test-bin_fit_unit
test-bin_fit_unit:
	@mkdir -p $(BIN_FIT_UNIT_DIR)
	PYTHONPATH=dv/model $(PYTHON) dv/tb/bin_fit/bin_fit_cases.py --out $(BIN_FIT_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(BIN_FIT_UNIT_DIR)/obj -I$(BIN_FIT_UNIT_DIR) \
	  --top-module tb_bin_fit $(BIN_FIT_RTL) dv/tb/bin_fit/tb_bin_fit.sv -o tb_bin_fit
	@$(call coverage_clear,unit,bin_fit_unit)
	@set -o pipefail; cd $(BIN_FIT_UNIT_DIR) && timeout 120 ./obj/tb_bin_fit +verilator+seed+7 +verilator+rand+reset+2 \
	  $(call coverage_file,unit,bin_fit_unit,run) | tee run.log
	@grep -q '^PASS bin_fit_unit' $(BIN_FIT_UNIT_DIR)/run.log
