# identification tests, on the Macro build of the top-level harness

IDENTIFY_SCORED := linear gain bitexact selection average abort_armed diverge_slow

IDENTIFY_DIR := $(BUILD)/identify_tb
IDENTIFY_CASES := dv/tests/cases
IDENTIFY_INPUTS := $(IDENTIFY_CASES)/identify_nr_1024.hex $(IDENTIFY_CASES)/identify_nr_2048.hex \
  $(IDENTIFY_CASES)/identify_nr_8192.hex $(IDENTIFY_CASES)/identify_gains.txt $(IDENTIFY_CASES)/diverge.txt
IDENTIFY_RUN_FLAGS := +verilator+seed+5 +verilator+rand+reset+2

# $(1) test, $(2) cycle limit. A test in IDENTIFY_SCORED passes on its
# scoring script, any other on its own PASS line.
define identify_rule
TESTS += identify_$(1)

.PHONY: test-identify_$(1)
test-identify_$(1): $(TOP_TB_MACRO) $(IDENTIFY_INPUTS)
	@rm -rf $(IDENTIFY_DIR)/$(1) && mkdir -p $(IDENTIFY_DIR)/$(1)
	@$(call coverage_clear,macro,identify_$(1))
	cd $(IDENTIFY_DIR)/$(1) && set -o pipefail && $(abspath $(TOP_TB_MACRO)) +TEST=$(1) +NAME=identify_$(1) \
	  +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=$(2) $(IDENTIFY_RUN_FLAGS) \
	  $(call coverage_file,macro,identify_$(1),run) 2>&1 | tee sim.log
	$(if $(filter $(1),$(IDENTIFY_SCORED)),$(PYTHON) dv/tb/identify/score_identify.py $(1) $(IDENTIFY_DIR)/$(1),@grep -q '^PASS identify_$(1):' $(IDENTIFY_DIR)/$(1)/sim.log)
endef

$(eval $(call identify_rule,abort,2000000))
$(eval $(call identify_rule,auto_gain,300000))
test-identify_auto_gain: $(IDENTIFY_CASES)/diverge_tones_1024.hex $(IDENTIFY_CASES)/diverge_tones.txt
$(eval $(call identify_rule,average,600000))
$(eval $(call identify_rule,bitexact,400000))
$(eval $(call identify_rule,clocks,1200000))
$(eval $(call identify_rule,diverge,600000))
$(eval $(call identify_rule,diverge_floor,1200000))
$(eval $(call identify_rule,diverge_floor8192,3000000))
$(eval $(call identify_rule,diverge_slow,1000000))
$(eval $(call identify_rule,gain,600000))
$(eval $(call identify_rule,linear,600000))
$(eval $(call identify_rule,rollback,400000))
$(eval $(call identify_rule,selection,400000))

# regenerates the committed inputs; the tests use the committed files
.PHONY: identify-cases
identify-cases:
	$(PYTHON) $(IDENTIFY_CASES)/identify_cases.py --out $(IDENTIFY_CASES)
