TESTS += correlator_unit

CORRELATOR_RTL := rtl/ozk_pkg.sv rtl/ozk_fp_pkg.sv rtl/ozk_cordic_mag.sv rtl/ozk_fp_from_fixed.sv \
  rtl/ozk_corr_reader.sv rtl/ozk_corr_basis.sv rtl/ozk_corr_scale.sv rtl/ozk_corr_lane.sv rtl/ozk_corr_tile.sv \
  rtl/ozk_correlator.sv
CORRELATOR_UNIT_DIR := $(BUILD)/correlator_unit

.PHONY: test-correlator_unit
test-correlator_unit:
	@rm -rf $(CORRELATOR_UNIT_DIR)/results.txt $(CORRELATOR_UNIT_DIR)/run.log $(CORRELATOR_UNIT_DIR)/sim_status \
	  $(CORRELATOR_UNIT_DIR)/scale.log $(CORRELATOR_UNIT_DIR)/scale_status
	@mkdir -p $(CORRELATOR_UNIT_DIR)
	$(PYTHON) dv/tb/correlator/gen_cases.py --out $(CORRELATOR_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(CORRELATOR_UNIT_DIR)/obj -I$(CORRELATOR_UNIT_DIR) \
	  --top-module tb_correlator $(CORRELATOR_RTL) dv/tb/correlator/tb_correlator.sv -o tb_correlator
	@$(call coverage_clear,unit,correlator_unit)
	@cd $(CORRELATOR_UNIT_DIR) && { timeout 300 ./obj/tb_correlator +verilator+seed+3 \
	  $(call coverage_file,unit,correlator_unit,correlator) > run.log 2>&1; \
	  echo $$? > sim_status; }
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(CORRELATOR_UNIT_DIR)/scale_obj \
	  --top-module tb_corr_scale rtl/ozk_pkg.sv rtl/ozk_corr_scale.sv dv/tb/correlator/tb_corr_scale.sv \
	  -o tb_corr_scale
	@cd $(CORRELATOR_UNIT_DIR) && { timeout 300 ./scale_obj/tb_corr_scale \
	  $(call coverage_file,unit,correlator_unit,scale) > scale.log 2>&1; \
	  echo $$? > scale_status; }
	@$(PYTHON) dv/tb/correlator/check_results.py --dir $(CORRELATOR_UNIT_DIR)
