TESTS += top_reset_random

.PHONY: test-top_reset_random
test-top_reset_random: $(TOP_TB_MACRO)
	$(call top_tb_reset_runs,top_reset_random,$(TOP_TB_MACRO),+TEST=reset +NAME=top_reset_random +MAX_CYCLES=20000,1:1 2:1 3:1 4:1 5:1 6:1)
