# corner-case tests on the Macro build of the top-level harness

$(eval $(call identify_rule,abort_phases,3000000))
$(eval $(call identify_rule,abort_armed,1500000))
$(eval $(call identify_rule,blanking,1000000))
$(eval $(call identify_rule,narrowband,1000000))
$(eval $(call identify_rule,swap_strobe,800000))
$(eval $(call identify_rule,verify_limits,900000))
$(eval $(call identify_rule,realign,800000))
$(eval $(call identify_rule,ref_chain,400000))

CORNER_INPUTS := $(IDENTIFY_INPUTS) $(IDENTIFY_CASES)/corner_tone_2048.hex $(IDENTIFY_CASES)/corner_tone.txt \
  $(IDENTIFY_CASES)/corner_tones_4096.hex $(IDENTIFY_CASES)/corner_tones.txt

# $(1) test, $(2) cycle limit, scored by score_corner.py
define corner_rule
TESTS += identify_$(1)

.PHONY: test-identify_$(1)
test-identify_$(1): $(TOP_TB_MACRO) $(CORNER_INPUTS)
	@rm -rf $(IDENTIFY_DIR)/$(1) && mkdir -p $(IDENTIFY_DIR)/$(1)
	@$(call coverage_clear,macro,identify_$(1))
	cd $(IDENTIFY_DIR)/$(1) && set -o pipefail && $(abspath $(TOP_TB_MACRO)) +TEST=$(1) +NAME=identify_$(1) \
	  +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=$(2) $(IDENTIFY_RUN_FLAGS) \
	  $(call coverage_file,macro,identify_$(1),run) 2>&1 | tee sim.log
	$(PYTHON) dv/tb/identify/score_corner.py $(1) $(IDENTIFY_DIR)/$(1)
endef

$(eval $(call corner_rule,overrange,400000))
$(eval $(call corner_rule,slip,1200000))
$(eval $(call corner_rule,slip_half48,400000))
$(eval $(call corner_rule,slip_half50,400000))
$(eval $(call corner_rule,slip_tone,400000))

# regenerates the committed tone case; the tests use the committed files
.PHONY: corner-cases
corner-cases:
	$(PYTHON) $(IDENTIFY_CASES)/corner_cases.py --out $(IDENTIFY_CASES)

SLIP_COMB_INPUTS := $(IDENTIFY_CASES)/slip_comb_a_1024.hex $(IDENTIFY_CASES)/slip_comb_b_1024.hex \
  $(IDENTIFY_CASES)/slip_comb_c_1024.hex

# scored by score_slip_comb.py
TESTS += identify_slip_comb

.PHONY: test-identify_slip_comb
test-identify_slip_comb: $(TOP_TB_MACRO) $(SLIP_COMB_INPUTS)
	@rm -rf $(IDENTIFY_DIR)/slip_comb && mkdir -p $(IDENTIFY_DIR)/slip_comb
	@$(call coverage_clear,macro,identify_slip_comb)
	cd $(IDENTIFY_DIR)/slip_comb && set -o pipefail && $(abspath $(TOP_TB_MACRO)) +TEST=slip_comb \
	  +NAME=identify_slip_comb +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=600000 $(IDENTIFY_RUN_FLAGS) \
	  $(call coverage_file,macro,identify_slip_comb,run) 2>&1 | tee sim.log
	$(PYTHON) dv/tb/identify/score_slip_comb.py identify_slip_comb $(IDENTIFY_DIR)/slip_comb

$(eval $(call identify_rule,slip_fail,4000000))

# regenerates the committed comb signals; the tests use the committed files
.PHONY: slip-comb-cases
slip-comb-cases:
	$(PYTHON) $(IDENTIFY_CASES)/slip_comb_cases.py --out $(IDENTIFY_CASES)
