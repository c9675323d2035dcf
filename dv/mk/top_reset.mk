TESTS += top_reset

.PHONY: test-top_reset
test-top_reset: $(TOP_TB_MACRO)
	$(call top_tb_run,top_reset,$(TOP_TB_MACRO),+TEST=reset $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=20000)
