# identification tests on the Macro top, one Verilator build shared by all

IDENTIFY_TESTS := linear gain bitexact selection rollback diverge abort average clocks
IDENTIFY_SCORED := linear gain bitexact selection average
TESTS += $(IDENTIFY_TESTS:%=identify_%)

IDENTIFY_DIR := $(BUILD)/identify_tb
IDENTIFY_BIN := $(IDENTIFY_DIR)/obj/Vozk_tb_identify
IDENTIFY_CASES := dv/tests/cases
IDENTIFY_SOURCES := dv/tb/identify/ozk_tb_identify.f \
  $(wildcard dv/tb/identify/*.sv dv/tb/identify/*.svh dv/tb/top/*.sv dv/tb/plant/*.sv)
IDENTIFY_INPUTS := $(IDENTIFY_CASES)/identify_nr_2048.hex $(IDENTIFY_CASES)/identify_nr_8192.hex \
  $(IDENTIFY_CASES)/identify_gains.txt
# registers start at zero, random initial state is the reset tests' job
IDENTIFY_RUN_FLAGS := +verilator+seed+5 +verilator+rand+reset+0

# small C++ functions so the compile spreads over every core
IDENTIFY_SPLIT := --output-split 4000 --output-split-cfuncs 400

$(IDENTIFY_BIN): $(RTL_MACRO_F) $(wildcard rtl/*.sv) $(IDENTIFY_SOURCES)
	@mkdir -p $(IDENTIFY_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps -f $(RTL_MACRO_F) \
	  -f dv/tb/identify/ozk_tb_identify.f --top-module ozk_tb_identify -Mdir $(IDENTIFY_DIR)/obj \
	  -o Vozk_tb_identify $(IDENTIFY_SPLIT) > $(IDENTIFY_DIR)/build.log 2>&1 \
	  || { tail -40 $(IDENTIFY_DIR)/build.log; exit 1; }

# $(1) test, $(2) cycle limit
define identify_rule
.PHONY: test-identify_$(1)
test-identify_$(1): $(IDENTIFY_BIN) $(IDENTIFY_INPUTS)
	@rm -rf $(IDENTIFY_DIR)/$(1) && mkdir -p $(IDENTIFY_DIR)/$(1)
	cd $(IDENTIFY_DIR)/$(1) && set -o pipefail && $(abspath $(IDENTIFY_BIN)) +TEST=$(1) \
	  +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=$(2) $(IDENTIFY_RUN_FLAGS) 2>&1 | tee sim.log
	$(if $(filter $(1),$(IDENTIFY_SCORED)),$(PYTHON) dv/tb/identify/score_identify.py $(1) $(IDENTIFY_DIR)/$(1),@grep -q '^PASS identify_$(1):' $(IDENTIFY_DIR)/$(1)/sim.log)
endef

$(eval $(call identify_rule,linear,600000))
$(eval $(call identify_rule,gain,600000))
$(eval $(call identify_rule,bitexact,400000))
$(eval $(call identify_rule,selection,400000))
$(eval $(call identify_rule,rollback,400000))
$(eval $(call identify_rule,diverge,600000))
$(eval $(call identify_rule,abort,2000000))
$(eval $(call identify_rule,average,600000))
$(eval $(call identify_rule,clocks,1200000))

# regenerates the committed inputs; the tests use the committed files
.PHONY: identify-cases
identify-cases:
	$(PYTHON) $(IDENTIFY_CASES)/identify_cases.py --out $(IDENTIFY_CASES)
