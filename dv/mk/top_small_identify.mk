# identification and tracking tests on the Small-cell build of the top-level harness

SMALL_IDENTIFY_DIR := $(BUILD)/small_identify_tb

# $(1) test, $(2) cycle limit; scored by score_small.py
define small_identify_rule
TESTS += $(1)

.PHONY: test-$(1)
test-$(1): $(TOP_TB_SMALL) $(IDENTIFY_INPUTS)
	@rm -rf $(SMALL_IDENTIFY_DIR)/$(1) && mkdir -p $(SMALL_IDENTIFY_DIR)/$(1)
	@$(call coverage_clear,small,$(1))
	cd $(SMALL_IDENTIFY_DIR)/$(1) && set -o pipefail && $(abspath $(TOP_TB_SMALL)) +TEST=$(1) +NAME=$(1) \
	  +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=$(2) $(IDENTIFY_RUN_FLAGS) \
	  $(call coverage_file,small,$(1),run) 2>&1 | tee sim.log
	$(PYTHON) dv/tb/identify/score_small.py $(1) $(SMALL_IDENTIFY_DIR)/$(1)
endef

$(eval $(call small_identify_rule,small_identify,700000))
$(eval $(call small_identify_rule,small_slope,900000))
$(eval $(call small_identify_rule,small_swaps,900000))
$(eval $(call small_identify_rule,small_track,1100000))
$(eval $(call small_identify_rule,small_abort,1400000))
$(eval $(call small_identify_rule,small_load,1100000))
$(eval $(call small_identify_rule,small_phases,900000))
$(eval $(call small_identify_rule,small_rollback,1500000))
$(eval $(call small_identify_rule,small_diverge_slow,1000000))
test-small_diverge_slow: $(IDENTIFY_CASES)/diverge_tones_1024.hex $(IDENTIFY_CASES)/diverge_tones.txt

# $(1) test, $(2) cycle limit, $(3) harness test name if not $(1); passes on
# the testbench's own PASS line
define small_plain_rule
TESTS += $(1)

.PHONY: test-$(1)
test-$(1): $(TOP_TB_SMALL) $(IDENTIFY_INPUTS)
	@rm -rf $(SMALL_IDENTIFY_DIR)/$(1) && mkdir -p $(SMALL_IDENTIFY_DIR)/$(1)
	@$(call coverage_clear,small,$(1))
	cd $(SMALL_IDENTIFY_DIR)/$(1) && set -o pipefail && $(abspath $(TOP_TB_SMALL)) +TEST=$(or $(3),$(1)) +NAME=$(1) \
	  +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=$(2) $(IDENTIFY_RUN_FLAGS) \
	  $(call coverage_file,small,$(1),run) 2>&1 | tee sim.log
	@grep -q '^PASS $(1):' $(SMALL_IDENTIFY_DIR)/$(1)/sim.log
endef

$(eval $(call small_plain_rule,small_abort_phases,6000000))
$(eval $(call small_plain_rule,small_auto_gain,250000))
test-small_auto_gain: $(IDENTIFY_CASES)/diverge_tones_1024.hex $(IDENTIFY_CASES)/diverge_tones.txt
$(eval $(call small_plain_rule,small_corners,2500000))
$(eval $(call small_plain_rule,small_realign,800000))
$(eval $(call small_plain_rule,small_ref_chain,400000))
$(eval $(call small_plain_rule,small_slip_tone,300000))
test-small_slip_tone: $(IDENTIFY_CASES)/corner_tones_4096.hex $(IDENTIFY_CASES)/corner_tones.txt
$(eval $(call small_plain_rule,small_diverge_floor,1200000,diverge_floor))
$(eval $(call small_plain_rule,small_diverge_floor8192,3000000,diverge_floor8192))
$(eval $(call small_plain_rule,small_slip_fail,4000000))
$(eval $(call small_plain_rule,small_gap,80000))
$(eval $(call small_plain_rule,small_low_drive,160000))
$(eval $(call small_plain_rule,small_out_of_window,120000))
$(eval $(call small_plain_rule,small_pivot,130000))

TESTS += small_slip_comb

.PHONY: test-small_slip_comb
test-small_slip_comb: $(TOP_TB_SMALL) $(SLIP_COMB_INPUTS)
	@rm -rf $(SMALL_IDENTIFY_DIR)/small_slip_comb && mkdir -p $(SMALL_IDENTIFY_DIR)/small_slip_comb
	@$(call coverage_clear,small,small_slip_comb)
	cd $(SMALL_IDENTIFY_DIR)/small_slip_comb && set -o pipefail && $(abspath $(TOP_TB_SMALL)) +TEST=small_slip_comb \
	  +NAME=small_slip_comb +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=600000 $(IDENTIFY_RUN_FLAGS) \
	  $(call coverage_file,small,small_slip_comb,run) 2>&1 | tee sim.log
	$(PYTHON) dv/tb/identify/score_slip_comb.py small_slip_comb $(SMALL_IDENTIFY_DIR)/small_slip_comb
