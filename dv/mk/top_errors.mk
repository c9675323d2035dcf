# error outcomes, meeting requests and interrupt sources at the top level, both builds

TESTS += top_errors top_irq top_small_errors top_small_irq

.PHONY: test-top_errors test-top_irq test-top_small_errors test-top_small_irq
test-top_errors: $(TOP_TB_MACRO)
	$(call top_tb_run,top_errors,$(TOP_TB_MACRO),+TEST=errors $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=200000)

test-top_irq: $(TOP_TB_MACRO)
	$(call top_tb_run,top_irq,$(TOP_TB_MACRO),+TEST=irq $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=100000)

test-top_small_errors: $(TOP_TB_SMALL)
	$(call top_tb_run,top_small_errors,$(TOP_TB_SMALL),+TEST=errors +NAME=top_small_errors $(TOP_TB_RUN_FLAGS) \
	  +MAX_CYCLES=200000)

test-top_small_irq: $(TOP_TB_SMALL)
	$(call top_tb_run,top_small_irq,$(TOP_TB_SMALL),+TEST=irq +NAME=top_small_irq $(TOP_TB_RUN_FLAGS) \
	  +MAX_CYCLES=100000)

TESTS += top_meet top_small_meet

.PHONY: test-top_meet test-top_small_meet
test-top_meet: $(TOP_TB_MACRO)
	$(call top_tb_run,top_meet,$(TOP_TB_MACRO),+TEST=meet $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=200000)

test-top_small_meet: $(TOP_TB_SMALL)
	$(call top_tb_run,top_small_meet,$(TOP_TB_SMALL),+TEST=meet +NAME=top_small_meet $(TOP_TB_RUN_FLAGS) \
	  +MAX_CYCLES=200000)

TESTS += top_job_result top_small_job_result

.PHONY: test-top_job_result test-top_small_job_result
test-top_job_result: $(TOP_TB_MACRO)
	$(call top_tb_run,top_job_result,$(TOP_TB_MACRO),+TEST=job_result $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=400000)

test-top_small_job_result: $(TOP_TB_SMALL)
	$(call top_tb_run,top_small_job_result,$(TOP_TB_SMALL),+TEST=job_result +NAME=top_small_job_result \
	  $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=400000)
