# the same testbench on the Small-cell top, compiled with OZK_TB_SMALL

TOP_TB_SMALL := $(TOP_TB_DIR)/small/Vozk_tb_top

$(TOP_TB_SMALL): $(RTL_SMALL_F) $(wildcard rtl/*.sv) $(TOP_TB_SOURCES)
	@mkdir -p $(TOP_TB_DIR)/small
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps +define+OZK_TB_SMALL -f $(RTL_SMALL_F) \
	  -f dv/tb/top/ozk_tb_top.f --top-module ozk_tb_top -Mdir $(TOP_TB_DIR)/small -o Vozk_tb_top $(TOP_TB_SPLIT) \
	  > $(TOP_TB_DIR)/small.log 2>&1 || { tail -40 $(TOP_TB_DIR)/small.log; exit 1; }

.PHONY: test-top_small_bypass test-top_small_peak_limit test-top_small_regs
test-top_small_bypass: $(TOP_TB_SMALL) $(TOP_TB_DIR)/nr_100.hex $(TOP_TB_DIR)/nr_2x100.hex
	$(call top_tb_run,top_small_bypass,$(TOP_TB_SMALL),+TEST=bypass +NAME=top_small_bypass $(TOP_TB_RUN_FLAGS) \
	  +NR_A=$(abspath $(TOP_TB_DIR)/nr_100.hex) +NR_B=$(abspath $(TOP_TB_DIR)/nr_2x100.hex) +MAX_CYCLES=20000)

test-top_small_peak_limit: $(TOP_TB_SMALL)
	$(call top_tb_run,top_small_peak_limit,$(TOP_TB_SMALL),+TEST=peak_limit +NAME=top_small_peak_limit \
	  $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=20000)

test-top_small_regs: $(TOP_TB_SMALL)
	$(call top_tb_run,top_small_regs,$(TOP_TB_SMALL),+TEST=regs +NAME=top_small_regs $(TOP_TB_RUN_FLAGS) \
	  +MAX_CYCLES=20000)
