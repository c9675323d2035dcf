TESTS += top_regs

.PHONY: test-top_regs
test-top_regs: $(TOP_TB_MACRO)
	$(call top_tb_run,top_regs,$(TOP_TB_MACRO),+TEST=regs $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=20000)
