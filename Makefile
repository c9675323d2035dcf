# Ozark-DPD build and verification targets

SHELL := /bin/bash
.DEFAULT_GOAL := all

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_MACRO_F := rtl/ozk_dpd_macro.f
RTL_SMALL_F := rtl/ozk_dpd_small.f

# shipped builds, each with top ozk_dpd_<build> and file list rtl/ozk_dpd_<build>.f
SHIPPED := macro small
INFRA := $(BUILD)/infra

# Every simulation build counts lines, branches and cover points, and every
# run of make test leaves its counts in COVERAGE_DATA/<scope>/<test>, where
# the scope is the shipped build it simulates (macro, small) or unit.
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_DATA := $(BUILD)/coverage/data
coverage_clear = rm -rf $(COVERAGE_DATA)/$(1)/$(2) && mkdir -p $(COVERAGE_DATA)/$(1)/$(2)
coverage_file = +verilator+coverage+file+$(abspath $(COVERAGE_DATA)/$(1)/$(2)/$(3).dat)

# simulation builds: optimized, assertions on, no -march=native
VERILATOR_SIM_FLAGS := --binary --timing --assert -O3 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
  --threads 1 -j $(JOBS) -CFLAGS -O2 $(COVERAGE_FLAGS)

# Verilator puts OBJCACHE in front of every compile. A one-line RTL change
# alters few of the generated C++ files, so a rebuild or a mutant copy
# recompiles the compile units that hold them and takes the rest from the
# cache. Copies inherit CCACHE_DIR, so they share the cache of the tree that
# started them. The sloppiness lets the precompiled headers be cached.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
endif

TESTS :=
TEST_FIRST :=
include $(sort $(wildcard dv/mk/*.mk))

.PHONY: all lint lint-format test elab synth synth-model synth-units synth-macro synth-small pnr pnr-report flow-setup mutants model clean \
  $(SHIPPED:%=lint-%) $(SHIPPED:%=elab-%)

all: lint test elab

test:
	@$(PYTHON) scripts/run_tests.py --make "$(MAKE)" --first "$(TEST_FIRST)" $(TESTS)

# lint
LINT_VERILATOR_FLAGS := --lint-only -Wall
LINT_SLANG_FLAGS := -q -Wextra -Werror

lint: $(SHIPPED:%=lint-%) lint-format

VERIBLE_FORMAT ?= verible-verilog-format

lint-format:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint format: $(VERIBLE_FORMAT) not found"; exit 1; }
	@status=0; \
	for file in rtl/*.sv; do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 \
	    || { echo "lint format: $$file is not Verible-formatted, run $(VERIBLE_FORMAT) --inplace $$file"; status=1; }; \
	done; \
	if [ $$status = 0 ]; then echo "lint format: every file in rtl/ is Verible-formatted"; fi; \
	exit $$status

$(SHIPPED:%=lint-%): lint-%:
	@test -f rtl/ozk_dpd_$*.f || { echo "lint $*: file list rtl/ozk_dpd_$*.f is missing"; exit 1; }
	@mkdir -p $(INFRA)/lint
	@set -o pipefail; status=0; \
	$(VERILATOR) $(LINT_VERILATOR_FLAGS) --top-module ozk_dpd_$* rtl/lint.vlt -f rtl/ozk_dpd_$*.f \
	  2>&1 | sed '/^- V/d' | tee $(INFRA)/lint/$*_verilator.log || status=1; \
	$(SLANG) $(LINT_SLANG_FLAGS) --top ozk_dpd_$* -f rtl/ozk_dpd_$*.f \
	  2>&1 | tee $(INFRA)/lint/$*_slang.log || status=1; \
	if [ $$status = 0 ]; then echo "lint $*: clean under verilator -Wall and slang -Wextra"; \
	else echo "lint $*: failed, logs in $(INFRA)/lint"; fi; \
	exit $$status

# elaboration
# read_slang drives every undriven bit from an x buffer, which check cannot see.
# Those buffers get $anyseq drivers, unused ones go in opt_clean, and the last
# select fails on any that is left.
FLOW_HOME ?= /opt/orfs/flow
RAM_LIBS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib))
elab_script = read_liberty -lib $(RAM_LIBS); \
  read_slang -D SYNTHESIS --top $(1) -f $(2); \
  hierarchy -check -top $(1); \
  proc; \
  check -assert -nolatches -noinit; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  setundef -anyseq t:$$buf; \
  opt_clean; \
  select -list t:$$anyseq %co2 w:* %i; \
  select -assert-none t:$$anyseq

elab: $(SHIPPED:%=elab-%)

$(SHIPPED:%=elab-%): elab-%:
	@test -f rtl/ozk_dpd_$*.f || { echo "elab $*: file list rtl/ozk_dpd_$*.f is missing"; exit 1; }
	@test -n "$(RAM_LIBS)" || { echo "elab $*: no fakeram7 Liberty files under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(INFRA)/elab
	@$(YOSYS) -q -l $(INFRA)/elab/$*.log -p '$(call elab_script,ozk_dpd_$*,rtl/ozk_dpd_$*.f)' \
	  || { grep -E '^(Warning|ERROR)|^ozk_dpd_$*/[^$$]' $(INFRA)/elab/$*.log | head -40; \
	       echo "elab $*: failed, log $(INFRA)/elab/$*.log"; exit 1; }
	@echo "elab $*: no latch, loop, initial value, undriven or multiply driven net"

# synthesis and layout in the stock flow, outside the repository
SYNTH_DESIGN ?= actuator
SYNTH_UNITS ?= actuator observation capture_mem ilc corr_lane corr_tile_shell corr_tile correlator \
  solver lut_gen bank_mgr seq regs bin_fit bin_slope actuator_small observation_small \
  bank_mgr_small seq_small regs_small
SYNTH_MIN_FREE_GB ?= 8
FLOW_WORK ?= /tmp/ozk_flow
SYNTH_CONFIG := syn/$(SYNTH_DESIGN)/config.mk
FLOW_DIR := $(abspath $(FLOW_WORK))/$(SYNTH_DESIGN)
# SYNTH_MEMORY_GB caps the address space of every flow process. Set it below
# the free memory, so that an overrun ends this run and not other builds.
SYNTH_MEMORY_GB ?=
FLOW_LIMIT := $(if $(SYNTH_MEMORY_GB),prlimit --as=$(shell echo $$(( $(SYNTH_MEMORY_GB) << 30 ))))
FLOW_MAKE := $(FLOW_LIMIT) env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL OZK_ROOT=$(CURDIR) \
  $(MAKE) -C $(FLOW_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(SYNTH_CONFIG)) \
  WORK_HOME=$(FLOW_DIR) NUM_CORES=$(JOBS)

flow-setup:
	@test -f $(SYNTH_CONFIG) || { echo "flow: $(SYNTH_CONFIG) is missing"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "flow: no flow scripts in $(FLOW_HOME)"; exit 1; }
	@case "$(FLOW_DIR)/" in "$(CURDIR)/"*) echo "flow: FLOW_WORK must be outside the repository"; exit 1;; esac
	@free_kb=$$(awk '/^MemAvailable:/ {print $$2}' /proc/meminfo); \
	if [ -z "$$free_kb" ] || [ $$free_kb -lt $$(( $(SYNTH_MIN_FREE_GB) * 1024 * 1024 )) ]; then \
	  echo "flow $(SYNTH_DESIGN): less than $(SYNTH_MIN_FREE_GB) GB of memory available, not started"; exit 1; \
	fi
	@mkdir -p $(FLOW_DIR)

# Every design is timed by OpenSTA with syn/sta.tcl after Yosys. The stock
# report reads the SDC that the flow writes back out, which loses the
# -subtract_pin_load of the reset tree, and it cannot load a black box,
# which has no LEF view.
STA ?= sta
flow_var = $$($(FLOW_MAKE) -s --no-print-directory print-$(1) | sed -n 's/^$(1): //p')

# Every synthesized design leaves a timing model of itself in MODEL_DIR. A
# design whose config lists MODEL_UNITS reads their models for its black boxes.
MODEL_DIR := $(abspath $(FLOW_WORK))/models
MODEL_UNITS := $(shell sed -n 's/^MODEL_UNITS *= *//p' $(SYNTH_CONFIG) 2>/dev/null)
run_sta = env OZK_RESET_IDEAL=1 RESULTS_DIR=$$results REPORTS_DIR=$$reports DESIGN_NAME=$$design \
  SYNTH_BLACKBOXES="$$boxes" WC_LIB_FILES="$$wc_libs" BC_LIB_FILES="$$bc_libs" \
  OZK_MODELS="$(MODEL_UNITS)" OZK_MODEL_DIR=$(MODEL_DIR) OZK_MODEL_NAME=$(SYNTH_DESIGN) \
  $(FLOW_LIMIT) $(STA) -exit -no_init syn/$(1)
flow_vars = results=$(call flow_var,RESULTS_DIR) && reports=$(call flow_var,REPORTS_DIR) \
  && design=$(call flow_var,DESIGN_NAME) && boxes="$(call flow_var,SYNTH_BLACKBOXES)" \
  && wc_libs="$(call flow_var,WC_LIB_FILES)" && bc_libs="$(call flow_var,BC_LIB_FILES)" \
  && test -n "$$results"
flow_report = $(PYTHON) scripts/flow_report.py --stage synth --models $(MODEL_DIR) \
  --name $(SYNTH_DESIGN) --units "$(MODEL_UNITS)" $(FLOW_DIR)
synth_steps = $(FLOW_MAKE) $$results/1_2_yosys.v && $(call run_sta,sta.tcl)

synth: flow-setup
	@for model in $(foreach unit,$(MODEL_UNITS),$(unit)_WC $(unit)_BC); do \
	  test -f $(MODEL_DIR)/$$model.lib || { \
	    echo "synth $(SYNTH_DESIGN): no timing model $$model in $(MODEL_DIR)"; exit 1; }; \
	done
	@set -o pipefail; \
	{ $(flow_vars) && $(FLOW_MAKE) clean_synth && $(synth_steps) \
	  && mkdir -p $(MODEL_DIR) && $(call run_sta,model.tcl); } > $(FLOW_DIR)/synth.log 2>&1 \
	  || { echo "synth $(SYNTH_DESIGN): flow failed, log $(FLOW_DIR)/synth.log"; exit 1; }
	@$(flow_report)

# Times again and models a design already synthesized in FLOW_DIR, with the
# present constraint, for instance once the models it reads exist.
synth-model: flow-setup
	@set -o pipefail; \
	{ $(flow_vars) && test -f $$results/1_2_yosys.v && mkdir -p $(MODEL_DIR) \
	  && cp $(CURDIR)/syn/constraint.sdc $$results/1_2_yosys.sdc \
	  && $(call run_sta,sta.tcl) && $(call run_sta,model.tcl); } > $(FLOW_DIR)/model.log 2>&1 \
	  || { echo "synth-model $(SYNTH_DESIGN): failed, log $(FLOW_DIR)/model.log"; exit 1; }
	@$(flow_report)

synth-units:
	@set -o pipefail; status=0; \
	for unit in $(SYNTH_UNITS); do \
	  out=$$($(MAKE) --no-print-directory synth SYNTH_DESIGN=$$unit 2>&1) || status=1; \
	  line=$$(printf '%s\n' "$$out" | grep -E '^(synth|flow)' | tail -n 1); \
	  printf '%-16s %s\n' "$$unit" "$${line:-no result line}"; \
	done; \
	exit $$status

# The full build is timed hierarchically. Each unit under the top is
# synthesized alone, and the top is timed against their models. A unit comes
# after the units whose models it reads.
MACRO_UNITS ?= corr_lane corr_tile_shell correlator actuator observation ilc solver lut_gen \
  bank_mgr seq regs
synth-macro:
	@status=0; \
	for unit in $(MACRO_UNITS); do \
	  $(MAKE) --no-print-directory synth SYNTH_DESIGN=$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory synth SYNTH_DESIGN=macro || status=1; \
	exit $$status

# The Small-cell build is timed the same way. Its units are synthesized with
# the Small-cell parameters, and the ILC engine, which has none, is shared
# with the Macro build.
SMALL_UNITS ?= observation_small actuator_small ilc bin_fit bin_slope bank_mgr_small seq_small \
  regs_small
synth-small:
	@status=0; \
	for unit in $(SMALL_UNITS); do \
	  $(MAKE) --no-print-directory synth SYNTH_DESIGN=$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory synth SYNTH_DESIGN=small || status=1; \
	exit $$status

pnr: flow-setup
	@$(FLOW_MAKE) clean_all finish > $(FLOW_DIR)/pnr.log 2>&1 \
	  || { echo "pnr $(SYNTH_DESIGN): flow failed, log $(FLOW_DIR)/pnr.log"; exit 1; }
	@$(PYTHON) scripts/flow_report.py --stage finish $(FLOW_DIR)

# Writes the final report of a finished layout again and checks it, for
# instance after a change to syn/finish.tcl. Nothing before it is rerun.
pnr-report: flow-setup
	@$(FLOW_MAKE) do-6_report > $(FLOW_DIR)/pnr_report.log 2>&1 \
	  || { echo "pnr-report $(SYNTH_DESIGN): flow failed, log $(FLOW_DIR)/pnr_report.log"; exit 1; }
	@$(PYTHON) scripts/flow_report.py --stage finish $(FLOW_DIR)

# mutants of joined units, each applied to a copy of the repository
mutants:
	@$(PYTHON) scripts/mutants.py run --build $(INFRA)/mutants --make "$(MAKE)" --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

# equivalence proofs of the proved mutants, each with its control fault
mutants-eqy:
	@for listing in dv/mutants/eqy/*.files; do \
	  $(PYTHON) scripts/mutants.py prove --id $$(basename $$listing .files) --build $(INFRA)/mutants --jobs $(JOBS) || exit 1; \
	done
