TESTS += model_selfcheck

.PHONY: test-model_selfcheck
test-model_selfcheck:
	$(PYTHON) dv/model/tests/run_selfchecks.py

# float study of the divergence rule over SNR, L and N, about a minute; not part of make test
.PHONY: study-divergence
study-divergence:
	$(PYTHON) dv/model/tests/study_divergence.py
