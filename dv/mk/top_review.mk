# directed tests of the second design-review cases, on the identification harness

REVIEW_SCORED := reidentify_baseline low_drive track_noisy

# $(1) test, $(2) cycle limit; a test in REVIEW_SCORED passes on score_review.py
define review_rule
TESTS += identify_$(1)

.PHONY: test-identify_$(1)
test-identify_$(1): $(TOP_TB_MACRO) $(IDENTIFY_INPUTS)
	@rm -rf $(IDENTIFY_DIR)/$(1) && mkdir -p $(IDENTIFY_DIR)/$(1)
	@$(call coverage_clear,macro,identify_$(1))
	cd $(IDENTIFY_DIR)/$(1) && set -o pipefail && $(abspath $(TOP_TB_MACRO)) +TEST=$(1) +NAME=identify_$(1) \
	  +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=$(2) $(IDENTIFY_RUN_FLAGS) \
	  $(call coverage_file,macro,identify_$(1),run) 2>&1 | tee sim.log
	$(if $(filter $(1),$(REVIEW_SCORED)),$(PYTHON) dv/tb/identify/score_review.py $(1) $(IDENTIFY_DIR)/$(1),@grep -q '^PASS identify_$(1):' $(IDENTIFY_DIR)/$(1)/sim.log)
endef

$(eval $(call review_rule,enable_hold,1200000))
$(eval $(call review_rule,low_drive,900000))
$(eval $(call review_rule,lut_load_track,600000))
$(eval $(call review_rule,reidentify_baseline,900000))
$(eval $(call review_rule,track_noisy,900000))
