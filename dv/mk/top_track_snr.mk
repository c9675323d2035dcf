# drift tracking at the closed-loop target's ORx SNR, and the model run that
# shows which drift test catches a tracking pass without the loop gain

$(eval $(call track_rule,track_drift_snr40,1400000))

TESTS += track_gain_model

.PHONY: test-track_gain_model
test-track_gain_model:
	$(PYTHON) dv/tb/identify/track_gain_model.py
