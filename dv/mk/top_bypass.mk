TESTS += top_bypass

.PHONY: test-top_bypass
test-top_bypass: $(TOP_TB_MACRO) $(TOP_TB_DIR)/nr_100.hex $(TOP_TB_DIR)/nr_2x100.hex
	$(call top_tb_run,top_bypass,$(TOP_TB_MACRO),+TEST=bypass $(TOP_TB_RUN_FLAGS) +NR_A=$(abspath $(TOP_TB_DIR)/nr_100.hex) +NR_B=$(abspath $(TOP_TB_DIR)/nr_2x100.hex) +MAX_CYCLES=20000)
