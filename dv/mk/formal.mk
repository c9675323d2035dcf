# SymbiYosys proofs (make formal) and their assertions in Verilator (test-formal_sva)

SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600

# proof name, folder and sby task, one entry each
FORMAL_PROOFS := select_ctrl:select_ctrl:kind \
  bank_swap:bank_swap:steering \
  peak_square_bound:peak_limiter:square_bound \
  peak_clamp_factor:peak_limiter:clamp_factor \
  peak_passed:peak_limiter:passed \
  peak_clamped:peak_limiter:clamped \
  capture:capture:bound \
  capture_outcome:capture:outcome
FORMAL_NAMES := $(foreach proof,$(FORMAL_PROOFS),$(word 1,$(subst :, ,$(proof))))
FORMAL_DIRS := $(sort $(foreach proof,$(FORMAL_PROOFS),$(word 2,$(subst :, ,$(proof)))))

TESTS += formal_sva

.PHONY: formal $(FORMAL_NAMES:%=formal-%) test-formal_sva

formal: $(FORMAL_NAMES:%=formal-%)
	@echo "formal: $(words $(FORMAL_NAMES)) proofs passed"

# sby reads the file list relative to the repository root
$(FORMAL_NAMES:%=formal-%): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@folder=$(word 2,$(subst :, ,$(filter $*:%,$(FORMAL_PROOFS)))); \
	task=$(word 3,$(subst :, ,$(filter $*:%,$(FORMAL_PROOFS)))); sby_file=dv/formal/$$folder/$$folder.sby; \
	dir=$(FORMAL_BUILD)/$*; log=$(FORMAL_BUILD)/$*.log; start=$$(date +%s); \
	test -f $$sby_file || { echo "formal $*: $$sby_file is missing"; exit 1; }; \
	command -v $(SBY) > /dev/null || { echo "formal $*: $(SBY) not found"; exit 1; }; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f $$sby_file $$task -d $$dir > $$log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc = 0 ] && grep -q "DONE (PASS, rc=0)" $$log; then \
	  how=$$(grep -o "successful proof by k-induction\|engine_0 (abc pdr) returned PASS" $$log | head -1); \
	  depth=$$(sed -n "s/^\($$task: *\)\{0,1\}depth *//p" $$sby_file | head -1); \
	  case "$$how" in \
	    *k-induction*) echo "formal $*: PASS, unbounded (k-induction at depth $$depth), $$seconds s";; \
	    *pdr*) echo "formal $*: PASS, unbounded (abc pdr), $$seconds s";; \
	    *) echo "formal $*: FAIL, passed without an unbounded proof, log $$log"; exit 1;; \
	  esac; \
	else \
	  status=$$(grep -o "DONE ([A-Z]*" $$log | tail -1 | sed 's/DONE (//'); \
	  [ $$rc = 124 ] && status=TIMEOUT; \
	  grep "failed assertion\|counterexample trace" $$log | sed 's/^SBY [0-9: ]*//' | head -8; \
	  echo "formal $*: FAIL ($${status:-no status}) after $$seconds s, log $$log"; exit 1; \
	fi

# the wrappers in one build, driven by random stimulus on a fixed seed
FORMAL_SVA_BUILD := $(FORMAL_BUILD)/sva
FORMAL_SVA_SOURCES := rtl/ozk_pkg.sv dv/formal/ozk_formal_sva_tb.sv
FORMAL_SVA_DIRS := -y rtl $(addprefix -y dv/formal/,$(FORMAL_DIRS))

$(FORMAL_SVA_BUILD)/Vtb: $(FORMAL_SVA_SOURCES) $(wildcard rtl/*.sv) $(wildcard dv/formal/*/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(FORMAL_SVA_DIRS) $(FORMAL_SVA_SOURCES) \
	  --top-module ozk_formal_sva_tb --Mdir $(@D) -o Vtb

# The run always ends after its 2,000,000 clocks, so the guard only stops a
# hung simulator. It sits well above the 12 s of processor time measured with
# coverage, because a loaded machine gave that run about half a core.
test-formal_sva: $(FORMAL_SVA_BUILD)/Vtb
	@$(call coverage_clear,unit,formal_sva)
	@timeout 180 $< +verilator+seed+7 +verilator+error+limit+100 $(call coverage_file,unit,formal_sva,run) \
	  > $(FORMAL_SVA_BUILD)/run.log 2>&1; rc=$$?; \
	fired=$$(grep -o "Assertion failed in [^:]*" $(FORMAL_SVA_BUILD)/run.log | sed 's/.*\.//' | sort -u | tr '\n' ' '); \
	summary=$$(sed -n 's/^formal_sva run: //p' $(FORMAL_SVA_BUILD)/run.log); \
	if [ $$rc = 0 ] && [ -n "$$summary" ] && [ -z "$$fired" ] && ! grep -q "%Error\|^FAIL" $(FORMAL_SVA_BUILD)/run.log; then \
	  echo "PASS formal_sva: $$summary"; \
	else \
	  grep "^FAIL" $(FORMAL_SVA_BUILD)/run.log; \
	  echo "FAIL formal_sva: exit $$rc, assertions fired: $${fired:-none}, log $(FORMAL_SVA_BUILD)/run.log"; exit 1; \
	fi
