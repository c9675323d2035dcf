# make coverage merges the data that make test left and reports it, so make
# test must run first

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_TARGET := 90
COVERAGE_SCOPES := $(SHIPPED) unit

# these run no RTL module, or run the observation testbench, which is built
# without coverage (see observation_unit.mk)
COVERAGE_SKIP := model_selfcheck regs_header top_regs_table track_gain_model \
  observation_unit observation_budget observation_align

.PHONY: coverage
coverage:
	@command -v $(VERILATOR_COVERAGE) > /dev/null || { echo "coverage: $(VERILATOR_COVERAGE) not found"; exit 1; }
	@mkdir -p $(COVERAGE_DIR)
	@for scope in $(COVERAGE_SCOPES); do \
	  rm -f $(COVERAGE_DIR)/$$scope.dat; \
	  files=$$(find $(COVERAGE_DATA)/$$scope -name '*.dat' 2> /dev/null | sort); \
	  [ -n "$$files" ] || continue; \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/$$scope.dat $$files > $(COVERAGE_DIR)/$$scope.log 2>&1 \
	    || { tail -5 $(COVERAGE_DIR)/$$scope.log; echo "coverage: merge of the $$scope data failed"; exit 1; }; \
	done
	@$(PYTHON) scripts/coverage_report.py --data $(COVERAGE_DATA) --merged $(COVERAGE_DIR) \
	  --builds $(SHIPPED) --target $(COVERAGE_TARGET) --tests "$(filter-out $(COVERAGE_SKIP),$(TESTS))"
