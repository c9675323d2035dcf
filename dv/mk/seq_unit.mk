# sequencer smoke tests at the top level with a compressing plant of the testbench's own:
# REF_CAPTURE, IDENTIFY, MONITOR, TRACK, VERIFY and ABORT on the Macro build, refused IDENTIFY
# on Small-cell, the ORx noise energy kept by IDENTIFY against a MONITOR, and the verified peak

SEQ_UNIT_DIR := $(BUILD)/seq_unit
SEQ_SMALL_DIR := $(BUILD)/seq_small
SEQ_NOISE_DIR := $(BUILD)/seq_noise
SEQ_NOISE_FLAGS := +NOISE_CHECK +ORX_NOISE=0.005 +LOG2_N=12 +LOG2_L=2
SEQ_PEAK_DIR := $(BUILD)/seq_peak
SEQ_UNIT_SEED := 5

# small C++ functions so the compile spreads over every core
SEQ_UNIT_SPLIT := --output-split 4000 --output-split-cfuncs 400

# The testbench watchdog (MAX_CLOCKS, 2,000,000 clocks) is the limit of these
# runs, and the wall-clock guard only stops a simulator that hangs. A passing
# seq_unit run with coverage takes about 110 s of processor time, and the guard
# leaves room for a run to reach the watchdog on a loaded machine.
SEQ_RUN_GUARD := 900

TESTS += seq_unit seq_small seq_noise seq_peak

$(SEQ_UNIT_DIR)/obj/Vozk_tb_seq: $(RTL_MACRO_F) $(wildcard rtl/*.sv) dv/tb/seq/ozk_tb_seq.sv
	@mkdir -p $(SEQ_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f $(RTL_MACRO_F) dv/tb/seq/ozk_tb_seq.sv $(SEQ_UNIT_SPLIT) \
	  --top-module ozk_tb_seq -Mdir $(SEQ_UNIT_DIR)/obj -o Vozk_tb_seq > $(SEQ_UNIT_DIR)/build.log 2>&1 \
	  || { tail -40 $(SEQ_UNIT_DIR)/build.log; exit 1; }

$(SEQ_SMALL_DIR)/obj/Vozk_tb_seq: $(RTL_SMALL_F) $(wildcard rtl/*.sv) dv/tb/seq/ozk_tb_seq.sv
	@mkdir -p $(SEQ_SMALL_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f $(RTL_SMALL_F) -GSMALL=1 dv/tb/seq/ozk_tb_seq.sv $(SEQ_UNIT_SPLIT) \
	  --top-module ozk_tb_seq -Mdir $(SEQ_SMALL_DIR)/obj -o Vozk_tb_seq > $(SEQ_SMALL_DIR)/build.log 2>&1 \
	  || { tail -40 $(SEQ_SMALL_DIR)/build.log; exit 1; }

# $(1) folder, $(2) build, $(3) test; passes only on the testbench's own PASS line
define seq_run
	@$(call coverage_clear,$(2),$(3))
	@cd $(1) && set -o pipefail && \
	  timeout $(SEQ_RUN_GUARD) ./obj/Vozk_tb_seq +verilator+seed+$(SEQ_UNIT_SEED) +verilator+rand+reset+2 $(call coverage_file,$(2),$(3),run) 2>&1 \
	  | tee sim.log
	@grep -q '^PASS seq_smoke:' $(1)/sim.log
endef

.PHONY: test-seq_unit test-seq_small test-seq_noise test-seq_peak
test-seq_unit: $(SEQ_UNIT_DIR)/obj/Vozk_tb_seq
	$(call seq_run,$(SEQ_UNIT_DIR),macro,seq_unit)

test-seq_small: $(SEQ_SMALL_DIR)/obj/Vozk_tb_seq
	$(call seq_run,$(SEQ_SMALL_DIR),small,seq_small)

test-seq_noise: $(SEQ_UNIT_DIR)/obj/Vozk_tb_seq
	@rm -rf $(SEQ_NOISE_DIR) && mkdir -p $(SEQ_NOISE_DIR)
	@$(call coverage_clear,macro,seq_noise)
	@cd $(SEQ_NOISE_DIR) && set -o pipefail && \
	  timeout $(SEQ_RUN_GUARD) $(abspath $(SEQ_UNIT_DIR))/obj/Vozk_tb_seq +verilator+seed+$(SEQ_UNIT_SEED) +verilator+rand+reset+2 \
	  $(SEQ_NOISE_FLAGS) $(call coverage_file,macro,seq_noise,run) 2>&1 | tee sim.log
	@grep -q '^PASS seq_noise:' $(SEQ_NOISE_DIR)/sim.log

test-seq_peak: $(SEQ_UNIT_DIR)/obj/Vozk_tb_seq
	@rm -rf $(SEQ_PEAK_DIR) && mkdir -p $(SEQ_PEAK_DIR)
	@$(call coverage_clear,macro,seq_peak)
	@cd $(SEQ_PEAK_DIR) && set -o pipefail && \
	  timeout $(SEQ_RUN_GUARD) $(abspath $(SEQ_UNIT_DIR))/obj/Vozk_tb_seq +verilator+seed+$(SEQ_UNIT_SEED) +verilator+rand+reset+2 \
	  +PEAK_CHECK $(call coverage_file,macro,seq_peak,run) 2>&1 | tee sim.log
	@grep -q '^PASS seq_peak:' $(SEQ_PEAK_DIR)/sim.log
