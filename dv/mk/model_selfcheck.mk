TESTS += model_selfcheck

.PHONY: test-model_selfcheck
test-model_selfcheck:
	$(PYTHON) dv/model/tests/run_selfchecks.py
