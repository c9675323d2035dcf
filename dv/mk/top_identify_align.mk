# identification tests that leave the alignment to the estimate, on the Macro build of the top-level harness

ALIGN_PLAIN := align_sweep noise_gain step_bound
ALIGN_SCORED := auto_step align_loop40 align_loop20 peak_full peak_backoff align_carrier
TESTS += $(ALIGN_PLAIN:%=identify_%) $(ALIGN_SCORED:%=identify_%)
ALIGN_INPUTS := $(IDENTIFY_INPUTS) $(IDENTIFY_CASES)/align_truth.txt $(IDENTIFY_CASES)/step_bound.txt \
  $(IDENTIFY_CASES)/align_tones.txt $(IDENTIFY_CASES)/align_tones_100.hex $(IDENTIFY_CASES)/align_tones_40.hex

# $(1) test, $(2) folder, $(3) cycle limit, $(4) coverage file; a failed run
# is still scored for its figures
define align_sim
	@rm -rf $(2) && mkdir -p $(2)
	-cd $(2) && $(abspath $(TOP_TB_MACRO)) +TEST=$(1) +NAME=identify_$(1) +CASES=$(abspath $(IDENTIFY_CASES)) \
	  +MAX_CYCLES=$(3) $(IDENTIFY_RUN_FLAGS) $(4) > sim.log 2>&1; grep -E '^(PASS|FAIL|DONE|error)' sim.log
endef

# $(1) test, $(2) cycle limit
define align_plain_rule
.PHONY: test-identify_$(1)
test-identify_$(1): $(TOP_TB_MACRO) $(ALIGN_INPUTS)
	@$(call coverage_clear,macro,identify_$(1))
	$(call align_sim,$(1),$(IDENTIFY_DIR)/$(1),$(2),$(call coverage_file,macro,identify_$(1),run))
	@grep -q '^PASS identify_$(1):' $(IDENTIFY_DIR)/$(1)/sim.log
endef

define align_scored_rule
.PHONY: test-identify_$(1)
test-identify_$(1): $(TOP_TB_MACRO) $(ALIGN_INPUTS)
	@$(call coverage_clear,macro,identify_$(1))
	$(call align_sim,$(1),$(IDENTIFY_DIR)/$(1),$(2),$(call coverage_file,macro,identify_$(1),run))
	$(PYTHON) dv/tb/identify/score_align.py $(1) $(IDENTIFY_DIR)/$(1)
endef

$(eval $(call align_plain_rule,align_sweep,600000))
$(eval $(call align_plain_rule,noise_gain,6000000))
$(eval $(call align_plain_rule,step_bound,800000))
$(eval $(call align_scored_rule,auto_step,400000))
$(eval $(call align_scored_rule,align_loop40,1000000))
$(eval $(call align_scored_rule,peak_full,1000000))
$(eval $(call align_scored_rule,peak_backoff,1000000))
$(eval $(call align_scored_rule,align_carrier,3000000))

# Measurements outside make test, which the delay-estimate figure does not
# cover: the sweep on a 40 MHz tone carrier and on the Small-cell build.
.PHONY: measure-identify_align_narrow measure-small_align_carrier
measure-identify_align_narrow: $(TOP_TB_MACRO) $(ALIGN_INPUTS)
	$(call align_sim,align_narrow,$(IDENTIFY_DIR)/align_narrow,1500000,)
	$(PYTHON) dv/tb/identify/score_align.py align_narrow $(IDENTIFY_DIR)/align_narrow

measure-small_align_carrier: $(TOP_TB_SMALL) $(ALIGN_INPUTS)
	@rm -rf $(IDENTIFY_DIR)/small_align_carrier && mkdir -p $(IDENTIFY_DIR)/small_align_carrier
	-cd $(IDENTIFY_DIR)/small_align_carrier && $(abspath $(TOP_TB_SMALL)) +TEST=small_align_carrier \
	  +NAME=identify_small_align_carrier +CASES=$(abspath $(IDENTIFY_CASES)) +MAX_CYCLES=3000000 \
	  $(IDENTIFY_RUN_FLAGS) > sim.log 2>&1; grep -E '^(PASS|FAIL|DONE|error)' sim.log
	$(PYTHON) dv/tb/identify/score_align.py small_align_carrier $(IDENTIFY_DIR)/small_align_carrier

# the 20 dB run is judged against a 40 dB run of its own
.PHONY: test-identify_align_loop20
test-identify_align_loop20: $(TOP_TB_MACRO) $(ALIGN_INPUTS)
	@$(call coverage_clear,macro,identify_align_loop20)
	$(call align_sim,align_loop40,$(IDENTIFY_DIR)/align_loop20_reference,1000000,\
	  $(call coverage_file,macro,identify_align_loop20,reference))
	$(call align_sim,align_loop20,$(IDENTIFY_DIR)/align_loop20,2000000,\
	  $(call coverage_file,macro,identify_align_loop20,run))
	$(PYTHON) dv/tb/identify/score_align.py align_loop20 $(IDENTIFY_DIR)/align_loop20 \
	  $(IDENTIFY_DIR)/align_loop20_reference

# regenerates the committed PA delay and gain, the divergence detections and signals and the tone carriers; the tests use the committed files
.PHONY: align-truth
align-truth:
	$(PYTHON) $(IDENTIFY_CASES)/align_truth.py --out $(IDENTIFY_CASES)
	$(PYTHON) $(IDENTIFY_CASES)/step_bound_cases.py --out $(IDENTIFY_CASES)
	$(PYTHON) $(IDENTIFY_CASES)/diverge_slow_cases.py --out $(IDENTIFY_CASES)
	$(PYTHON) $(IDENTIFY_CASES)/align_tone_cases.py --out $(IDENTIFY_CASES)
