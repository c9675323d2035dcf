# the top-level tests that also run on the Small-cell build

TESTS += top_small_bypass top_small_peak_limit top_small_regs top_small_reset top_small_reset_random

.PHONY: test-top_small_bypass test-top_small_peak_limit test-top_small_regs test-top_small_reset \
  test-top_small_reset_random
test-top_small_bypass: $(TOP_TB_SMALL) $(TOP_TB_DIR)/nr_100.hex $(TOP_TB_DIR)/nr_2x100.hex
	$(call top_tb_run,top_small_bypass,$(TOP_TB_SMALL),+TEST=bypass +NAME=top_small_bypass $(TOP_TB_RUN_FLAGS) \
	  +NR_A=$(abspath $(TOP_TB_DIR)/nr_100.hex) +NR_B=$(abspath $(TOP_TB_DIR)/nr_2x100.hex) +MAX_CYCLES=20000)

test-top_small_peak_limit: $(TOP_TB_SMALL)
	$(call top_tb_run,top_small_peak_limit,$(TOP_TB_SMALL),+TEST=peak_limit +NAME=top_small_peak_limit \
	  $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=20000)

test-top_small_regs: $(TOP_TB_SMALL)
	$(call top_tb_run,top_small_regs,$(TOP_TB_SMALL),+TEST=regs +NAME=top_small_regs $(TOP_TB_RUN_FLAGS) \
	  +MAX_CYCLES=20000)

test-top_small_reset: $(TOP_TB_SMALL)
	$(call top_tb_run,top_small_reset,$(TOP_TB_SMALL),+TEST=reset +NAME=top_small_reset $(TOP_TB_RUN_FLAGS) \
	  +MAX_CYCLES=20000)

test-top_small_reset_random: $(TOP_TB_SMALL)
	$(call top_tb_reset_runs,top_small_reset_random,$(TOP_TB_SMALL),+TEST=reset +NAME=top_small_reset_random \
	  +MAX_CYCLES=20000,1:1 2:2 3:3 4:4 5:5 6:6 7:1)
