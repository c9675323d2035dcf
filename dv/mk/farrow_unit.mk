TESTS += farrow_unit

FARROW_UNIT_RTL := rtl/ozk_farrow_pkg.sv rtl/ozk_farrow.sv
FARROW_UNIT_DIR := $(BUILD)/farrow_unit

.PHONY: test-farrow_unit
test-farrow_unit:
	@mkdir -p $(FARROW_UNIT_DIR)
	$(PYTHON) dv/tb/farrow/gen_farrow_cases.py --out $(FARROW_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(FARROW_UNIT_DIR)/obj -I$(FARROW_UNIT_DIR) \
	  --top-module tb_farrow $(FARROW_UNIT_RTL) dv/tb/farrow/tb_farrow.sv -o tb_farrow
	@$(call coverage_clear,unit,farrow_unit)
	@set -o pipefail; cd $(FARROW_UNIT_DIR) && timeout 120 ./obj/tb_farrow +verilator+seed+3 \
	  $(call coverage_file,unit,farrow_unit,run) | tee run.log
	@grep -q '^PASS farrow_unit' $(FARROW_UNIT_DIR)/run.log
