TESTS += fp_unit

FP_RTL := rtl/ozk_pkg.sv rtl/ozk_fp_pkg.sv rtl/ozk_fp_add.sv rtl/ozk_fp_mul.sv rtl/ozk_fp_cmp.sv \
  rtl/ozk_fp_cmac.sv rtl/ozk_fp_rsqrt_seed.sv rtl/ozk_fp_rsqrt.sv rtl/ozk_fp_from_fixed.sv \
  rtl/ozk_fp_to_fixed.sv rtl/ozk_seq_div.sv
FP_UNIT_DIR := $(BUILD)/fp_unit

.PHONY: test-fp_unit
test-fp_unit:
	@mkdir -p $(FP_UNIT_DIR)
	$(PYTHON) dv/tb/fp/gen_fp_vectors.py --out $(FP_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(FP_UNIT_DIR)/obj -I$(FP_UNIT_DIR) \
	  --top-module tb_fp $(FP_RTL) dv/tb/fp/tb_fp.sv -o tb_fp
	@$(call coverage_clear,unit,fp_unit)
	@set -o pipefail; cd $(FP_UNIT_DIR) && timeout 600 ./obj/tb_fp +verilator+seed+7 \
	  $(call coverage_file,unit,fp_unit,run) | tee run.log
	@grep -q '^PASS fp_unit' $(FP_UNIT_DIR)/run.log
