# ILC engine testbench against the model in dv/tb/ilc/ilc_cases.py

ILC_TB_BUILD := $(BUILD)/ilc_unit
ILC_TB_SOURCES := rtl/ozk_pkg.sv dv/tb/ilc/ozk_tb_ilc.sv
ILC_TB_SEED := 7

TESTS += ilc_unit

$(ILC_TB_BUILD)/Vtb: $(ILC_TB_SOURCES) $(wildcard rtl/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -y rtl $(ILC_TB_SOURCES) --top-module ozk_tb_ilc \
	  --Mdir $(@D) -o Vtb

.PHONY: test-ilc_unit

test-ilc_unit: $(ILC_TB_BUILD)/Vtb
	$(PYTHON) dv/tb/ilc/ilc_cases.py --out $(ILC_TB_BUILD)/cases --seed $(ILC_TB_SEED)
	@$(call coverage_clear,unit,ilc_unit)
	set -o pipefail; timeout 600 $(ILC_TB_BUILD)/Vtb +cases=$(ILC_TB_BUILD)/cases \
	  $(call coverage_file,unit,ilc_unit,run) | tee $(ILC_TB_BUILD)/sim.log
	grep -q '^PASS ilc_unit' $(ILC_TB_BUILD)/sim.log
