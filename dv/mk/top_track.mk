# tracking, monitoring and reset tests on the Macro build of the top-level harness

TRACK_DIR := $(BUILD)/track_tb
TRACK_SCORED := monitor_delay

# $(1) test, $(2) cycle limit. A test in TRACK_SCORED passes on its scoring
# script, any other on its own PASS line.
define track_rule
TESTS += $(1)

.PHONY: test-$(1)
test-$(1): $(TOP_TB_MACRO) $(IDENTIFY_INPUTS)
	@rm -rf $(TRACK_DIR)/$(1) && mkdir -p $(TRACK_DIR)/$(1)
	@$(call coverage_clear,macro,$(1))
	cd $(TRACK_DIR)/$(1) && set -o pipefail && $(abspath $(TOP_TB_MACRO)) +TEST=$(1) +NAME=$(1) \
	  +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=$(2) $(IDENTIFY_RUN_FLAGS) \
	  $(call coverage_file,macro,$(1),run) 2>&1 | tee sim.log
	$(if $(filter $(1),$(TRACK_SCORED)),$(PYTHON) dv/tb/identify/score_track.py $(1) $(TRACK_DIR)/$(1),@grep -q '^PASS $(1):' $(TRACK_DIR)/$(1)/sim.log)
endef

$(eval $(call track_rule,live_slip,1500000))
$(eval $(call track_rule,monitor_delay,700000))
$(eval $(call track_rule,monitor_spread,700000))
$(eval $(call track_rule,reset_phases,3000000))
$(eval $(call track_rule,track_drift,1400000))
$(eval $(call track_rule,track_drift_gain2,1400000))
