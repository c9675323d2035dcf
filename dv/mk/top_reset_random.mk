TESTS += top_reset_random

.PHONY: test-top_reset_random
test-top_reset_random: $(TOP_TB_MACRO)
	$(call top_tb_run,top_reset_random,$(TOP_TB_MACRO),+TEST=reset +NAME=top_reset_random $(TOP_TB_RANDOM_FLAGS) +MAX_CYCLES=20000)
