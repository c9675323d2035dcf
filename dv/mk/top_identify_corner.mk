# corner-case tests on the identification testbench, sharing its build

CORNER_TESTS := overrange blanking slip narrowband swap_strobe slip_half48 slip_half50 abort_phases
CORNER_SCORED := overrange slip slip_half48 slip_half50
TESTS += $(CORNER_TESTS:%=identify_%)

CORNER_INPUTS := $(IDENTIFY_INPUTS) $(IDENTIFY_CASES)/corner_tone_2048.hex $(IDENTIFY_CASES)/corner_tone.txt

# $(1) test, $(2) cycle limit
define corner_rule
.PHONY: test-identify_$(1)
test-identify_$(1): $(IDENTIFY_BIN) $(CORNER_INPUTS)
	@rm -rf $(IDENTIFY_DIR)/$(1) && mkdir -p $(IDENTIFY_DIR)/$(1)
	cd $(IDENTIFY_DIR)/$(1) && set -o pipefail && $(abspath $(IDENTIFY_BIN)) +TEST=$(1) \
	  +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=$(2) $(IDENTIFY_RUN_FLAGS) 2>&1 | tee sim.log
	$(if $(filter $(1),$(CORNER_SCORED)),$(PYTHON) dv/tb/identify/score_corner.py $(1) $(IDENTIFY_DIR)/$(1),@grep -q '^PASS identify_$(1):' $(IDENTIFY_DIR)/$(1)/sim.log)
endef

$(eval $(call corner_rule,overrange,400000))
$(eval $(call corner_rule,blanking,1000000))
$(eval $(call corner_rule,slip,1200000))
$(eval $(call corner_rule,narrowband,1000000))
$(eval $(call corner_rule,swap_strobe,800000))
$(eval $(call corner_rule,slip_half48,400000))
$(eval $(call corner_rule,slip_half50,400000))
$(eval $(call corner_rule,abort_phases,3000000))

# regenerates the committed tone case; the tests use the committed files
.PHONY: corner-cases
corner-cases:
	$(PYTHON) $(IDENTIFY_CASES)/corner_cases.py --out $(IDENTIFY_CASES)
