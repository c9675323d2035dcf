# top-level harness, one Verilator build per shipped top, shared by every top_* and identify_* test

TOP_TB_DIR := $(BUILD)/top_tb
TOP_TB_MACRO := $(TOP_TB_DIR)/macro/Vozk_tb_top
TOP_TB_SMALL := $(TOP_TB_DIR)/small/Vozk_tb_top
TOP_TB_SOURCES := dv/tb/top/ozk_tb_top.f \
  $(wildcard dv/tb/top/*.sv dv/tb/top/*.svh dv/tb/identify/*.svh dv/tb/plant/*.sv)
TOP_TB_SEED := 1

# small C++ functions so that the compile spreads over every core
TOP_TB_SPLIT := --output-split 4000 --output-split-cfuncs 400

# The harness C++ is mostly test coroutines of 10,000 to 40,000 lines, which
# gcc compiles at -O1 in about half the CPU time of -O2, for about 14% more
# simulation time (identify_clocks).
TOP_TB_CFLAGS := -CFLAGS -O1

# Every top-level test waits for these builds, so make test starts them first
# and gives them more compile jobs than a unit build (FIRST_JOBS).
TEST_FIRST += $(TOP_TB_MACRO) $(TOP_TB_SMALL)
FIRST_JOBS ?= $(JOBS)

# every flop and memory starts at a random value drawn from the fixed seed
TOP_TB_RUN_FLAGS := +verilator+seed+$(TOP_TB_SEED) +verilator+rand+reset+2

# $(1) build, $(2) its defines
define top_tb_build
	@mkdir -p $(TOP_TB_DIR)/$(1)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j $(FIRST_JOBS) $(TOP_TB_CFLAGS) --timescale 1ns/1ps $(2) -f rtl/ozk_dpd_$(1).f -f dv/tb/top/ozk_tb_top.f \
	  --top-module ozk_tb_top -Mdir $(TOP_TB_DIR)/$(1) -o Vozk_tb_top $(TOP_TB_SPLIT) \
	  > $(TOP_TB_DIR)/$(1).log 2>&1 \
	  || { tail -40 $(TOP_TB_DIR)/$(1).log; exit 1; }
endef

$(TOP_TB_MACRO): $(RTL_MACRO_F) $(wildcard rtl/*.sv) $(TOP_TB_SOURCES)
	$(call top_tb_build,macro,)

$(TOP_TB_SMALL): $(RTL_SMALL_F) $(wildcard rtl/*.sv) $(TOP_TB_SOURCES)
	$(call top_tb_build,small,+define+OZK_TB_SMALL)

# NR test signals, one 100 MHz carrier and two side by side
$(TOP_TB_DIR)/nr_100.hex: dv/model/ozk_model/waveform.py
	@mkdir -p $(TOP_TB_DIR)
	$(PYTHON) $< --out $@ --samples 12000 --carriers 100:30 --rms-dbfs -12 --crest-db 8 --seed 11

$(TOP_TB_DIR)/nr_2x100.hex: dv/model/ozk_model/waveform.py
	@mkdir -p $(TOP_TB_DIR)
	$(PYTHON) $< --out $@ --samples 12000 --carriers 100:30:-50,100:30:50 --rms-dbfs -12 --crest-db 8 --seed 12

# $(1) binary
top_tb_scope = $(if $(filter $(TOP_TB_SMALL),$(1)),small,macro)

# $(1) target name, $(2) binary, $(3) plusargs including +TEST; passes only on
# the testbench's own PASS line
define top_tb_run
	@rm -rf $(BUILD)/$(1) && mkdir -p $(BUILD)/$(1)
	@$(call coverage_clear,$(call top_tb_scope,$(2)),$(1))
	cd $(BUILD)/$(1) && set -o pipefail && $(abspath $(2)) $(3) \
	  $(call coverage_file,$(call top_tb_scope,$(2)),$(1),run) 2>&1 | tee sim.log
	@grep -q '^PASS top_' $(BUILD)/$(1)/sim.log
endef

# $(1) target name, $(2) binary, $(3) plusargs including +TEST, $(4) runs as
# seed:clocks, each from random state with a power-on reset of that many
# clocks, in its own folder. Passes only if every run prints its PASS line.
define top_tb_reset_runs
	@rm -rf $(BUILD)/$(1) && mkdir -p $(BUILD)/$(1)
	@$(call coverage_clear,$(call top_tb_scope,$(2)),$(1))
	@status=0; for run in $(4); do \
	  seed=$${run%:*}; clocks=$${run#*:}; dir=$(BUILD)/$(1)/seed_$$seed; mkdir -p $$dir; \
	  echo "$(1): seed $$seed, power-on reset of $$clocks clock(s)"; \
	  ( cd $$dir && $(abspath $(2)) $(3) +verilator+seed+$$seed +verilator+rand+reset+2 +POWER_RESET=$$clocks \
	    $(call coverage_file,$(call top_tb_scope,$(2)),$(1),seed_$$seed) > sim.log 2>&1 ); \
	  grep -E '^(PASS|FAIL|error|\[)|Assertion|%Error' $$dir/sim.log | head -20; \
	  grep -q '^PASS top_' $$dir/sim.log || status=1; \
	done; exit $$status
endef
