TESTS += top_peak_limit

.PHONY: test-top_peak_limit
test-top_peak_limit: $(TOP_TB_MACRO)
	$(call top_tb_run,top_peak_limit,$(TOP_TB_MACRO),+TEST=peak_limit $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=20000)
