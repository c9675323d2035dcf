# selection and source changes at the top level, scored against the bit-exact actuator model

TESTS += identify_modes

.PHONY: test-identify_modes
test-identify_modes: $(TOP_TB_MACRO) $(IDENTIFY_INPUTS)
	@rm -rf $(IDENTIFY_DIR)/modes && mkdir -p $(IDENTIFY_DIR)/modes
	@$(call coverage_clear,macro,identify_modes)
	cd $(IDENTIFY_DIR)/modes && set -o pipefail && $(abspath $(TOP_TB_MACRO)) +TEST=modes +NAME=identify_modes \
	  +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=1500000 $(IDENTIFY_RUN_FLAGS) \
	  $(call coverage_file,macro,identify_modes,run) 2>&1 | tee sim.log
	$(PYTHON) dv/tb/identify/score_modes.py $(IDENTIFY_DIR)/modes
