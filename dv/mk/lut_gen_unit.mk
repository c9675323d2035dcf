TESTS += lut_gen_unit

LUT_GEN_RTL = $(FP_RTL) rtl/ozk_lut_gen.sv
LUT_GEN_UNIT_DIR := $(BUILD)/lut_gen_unit

.PHONY: test-lut_gen_unit
test-lut_gen_unit:
	@mkdir -p $(LUT_GEN_UNIT_DIR)/macro $(LUT_GEN_UNIT_DIR)/small
	$(PYTHON) dv/tb/lut_gen/gen_lut_cases.py --out $(LUT_GEN_UNIT_DIR)/macro --branches 12
	$(PYTHON) dv/tb/lut_gen/gen_lut_cases.py --out $(LUT_GEN_UNIT_DIR)/small --branches 1
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(LUT_GEN_UNIT_DIR)/macro/obj -I$(LUT_GEN_UNIT_DIR)/macro \
	  --top-module tb_lut_gen $(LUT_GEN_RTL) dv/tb/lut_gen/tb_lut_gen.sv -o tb_lut_gen
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(LUT_GEN_UNIT_DIR)/small/obj -I$(LUT_GEN_UNIT_DIR)/small \
	  --top-module tb_lut_gen $(LUT_GEN_RTL) dv/tb/lut_gen/tb_lut_gen.sv -o tb_lut_gen
	@$(call coverage_clear,unit,lut_gen_unit)
	@set -o pipefail; cd $(LUT_GEN_UNIT_DIR)/macro && timeout 300 ./obj/tb_lut_gen +verilator+seed+5 \
	  $(call coverage_file,unit,lut_gen_unit,macro) | tee run.log
	@set -o pipefail; cd $(LUT_GEN_UNIT_DIR)/small && timeout 300 ./obj/tb_lut_gen +verilator+seed+5 \
	  $(call coverage_file,unit,lut_gen_unit,small) | tee run.log
	@grep -q '^PASS lut_gen_unit' $(LUT_GEN_UNIT_DIR)/macro/run.log
	@grep -q '^PASS lut_gen_unit' $(LUT_GEN_UNIT_DIR)/small/run.log
