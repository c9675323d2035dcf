# observation unit: delay search and fractional delay, on the unit testbench

TESTS += observation_align

.PHONY: test-observation_align
test-observation_align: $(BUILD)/observation_unit/obj/Vtb
	$(PYTHON) dv/tb/observation/run_observation.py --suite align --sim $< \
	  --workdir $(BUILD)/observation_align/run
