# actuator testbench, one Verilator build per branch count, and the pair with the bank manager

ACT_TB_BUILD := $(BUILD)/actuator_tb
ACT_TB_SOURCES := rtl/ozk_pkg.sv dv/tb/actuator/ozk_tb_actuator.sv
ACT_TB_BANK_SOURCES := rtl/ozk_pkg.sv dv/tb/actuator/ozk_tb_actuator_bank.sv
ACT_TB_RUN = PYTHONPATH=dv/model $(PYTHON) dv/tb/actuator/run_actuator.py --jobs $(JOBS)
ACT_TB_MACRO_TESTS := bitexact taps swap limit reset lut_read nmse

TESTS += $(addprefix actuator_,$(ACT_TB_MACRO_TESTS)) actuator_small actuator_bank

# submodules are found by file name in rtl/
$(ACT_TB_BUILD)/branches%/Vtb: $(ACT_TB_SOURCES) $(wildcard rtl/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -y rtl $(ACT_TB_SOURCES) --top-module ozk_tb_actuator \
	  -GBRANCHES=$* --Mdir $(@D) -o Vtb

$(ACT_TB_BUILD)/bank/Vtb: $(ACT_TB_BANK_SOURCES) $(wildcard rtl/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -y rtl $(ACT_TB_BANK_SOURCES) \
	  --top-module ozk_tb_actuator_bank --Mdir $(@D) -o Vtb

.PHONY: $(addprefix test-actuator_,$(ACT_TB_MACRO_TESTS)) test-actuator_small test-actuator_bank

$(addprefix test-actuator_,$(ACT_TB_MACRO_TESTS)): test-actuator_%: $(ACT_TB_BUILD)/branches12/Vtb
	$(ACT_TB_RUN) --sim $< --test $* --workdir $(BUILD)/actuator_$* --coverage $(COVERAGE_DATA)/unit/actuator_$*

test-actuator_small: $(ACT_TB_BUILD)/branches1/Vtb
	$(ACT_TB_RUN) --sim $< --test small --workdir $(BUILD)/actuator_small \
	  --coverage $(COVERAGE_DATA)/unit/actuator_small

test-actuator_bank: $(ACT_TB_BUILD)/bank/Vtb
	$(ACT_TB_RUN) --sim $< --test bank --workdir $(BUILD)/actuator_bank \
	  --coverage $(COVERAGE_DATA)/unit/actuator_bank
