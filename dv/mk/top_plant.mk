TESTS += top_plant

# the testbench logs its plant, and the Python mirror replays and judges it
.PHONY: test-top_plant
test-top_plant: $(TOP_TB_MACRO) $(TOP_TB_DIR)/nr_100.hex $(TOP_TB_DIR)/nr_2x100.hex
	@rm -rf $(BUILD)/top_plant && mkdir -p $(BUILD)/top_plant
	@$(call coverage_clear,macro,top_plant)
	cd $(BUILD)/top_plant && set -o pipefail && $(abspath $(TOP_TB_MACRO)) +TEST=plant $(TOP_TB_RUN_FLAGS) \
	  +NR_A=$(abspath $(TOP_TB_DIR)/nr_100.hex) +NR_B=$(abspath $(TOP_TB_DIR)/nr_2x100.hex) \
	  +PLANT_LOG=plant.log +MAX_CYCLES=20000 $(call coverage_file,macro,top_plant,run) 2>&1 | tee sim.log
	@grep -q '^LOGGED top_plant:' $(BUILD)/top_plant/sim.log
	$(PYTHON) dv/model/ozk_model/plant.py $(BUILD)/top_plant/plant.log --name top_plant
