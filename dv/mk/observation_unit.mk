# observation unit: capture memory, captures and conditioned read stream

TESTS += observation_unit

OBS_UNIT_BUILD := $(BUILD)/observation_unit
OBS_UNIT_RTL := rtl/ozk_pkg.sv rtl/ozk_fp_pkg.sv rtl/ozk_farrow_pkg.sv rtl/ozk_ram_sp.sv rtl/ozk_capture_mem.sv \
  rtl/ozk_word_pack.sv rtl/ozk_obs_steer.sv rtl/ozk_obs_capture.sv rtl/ozk_obs_blank.sv rtl/ozk_obs_slip.sv \
  rtl/ozk_seq_div.sv rtl/ozk_obs_accumulator.sv rtl/ozk_obs_search_stream.sv rtl/ozk_obs_search.sv \
  rtl/ozk_obs_reader.sv rtl/ozk_farrow.sv rtl/ozk_obs_gain.sv rtl/ozk_obs_cond.sv \
  rtl/ozk_cordic_mag.sv rtl/ozk_recip_table.sv rtl/ozk_recip.sv rtl/ozk_fp_add.sv rtl/ozk_fp_mul.sv \
  rtl/ozk_fp_rsqrt_seed.sv rtl/ozk_fp_rsqrt.sv rtl/ozk_fp_from_fixed.sv rtl/ozk_fp_to_fixed.sv \
  rtl/ozk_obs_gain_est.sv rtl/ozk_obs_refine.sv \
  rtl/ozk_observation.sv
OBS_UNIT_TB := dv/tb/observation/tb_observation.sv

# Built without coverage, because gcc takes over an hour of processor time on
# one generated file of the instrumented testbench. The observation RTL is
# counted from the top-level runs of both builds instead.
$(OBS_UNIT_BUILD)/obj/Vtb: $(OBS_UNIT_RTL) $(OBS_UNIT_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(filter-out $(COVERAGE_FLAGS),$(VERILATOR_SIM_FLAGS)) $(OBS_UNIT_RTL) $(OBS_UNIT_TB) \
	  --top-module tb_observation \
	  --Mdir $(@D) -o Vtb

.PHONY: test-observation_unit
test-observation_unit: $(OBS_UNIT_BUILD)/obj/Vtb
	$(PYTHON) dv/tb/observation/run_observation.py --sim $< --workdir $(OBS_UNIT_BUILD)/run \
	  --skip search_budget

# the clock budget of search, refinement and gain on its own, a listed known failure
TESTS += observation_budget

.PHONY: test-observation_budget
test-observation_budget: $(OBS_UNIT_BUILD)/obj/Vtb
	$(PYTHON) dv/tb/observation/run_observation.py --sim $< --workdir $(OBS_UNIT_BUILD)/budget \
	  --only search_budget --name observation_budget

# one-port RAM wrapper on its macro tiling, with behavioral stand-ins for the macros
TESTS += observation_ram

OBS_RAM_BUILD := $(BUILD)/observation_ram
OBS_RAM_SOURCES := rtl/ozk_ram_macro.sv rtl/ozk_ram_sp.sv dv/tb/observation/fakeram_models.sv \
  dv/tb/observation/tb_ram_sp.sv

$(OBS_RAM_BUILD)/obj/Vtb: $(OBS_RAM_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -DSYNTHESIS $(OBS_RAM_SOURCES) --top-module tb_ram_sp \
	  --Mdir $(@D) -o Vtb

.PHONY: test-observation_ram
test-observation_ram: $(OBS_RAM_BUILD)/obj/Vtb
	@$(call coverage_clear,unit,observation_ram)
	$< $(call coverage_file,unit,observation_ram,run) | tee $(OBS_RAM_BUILD)/sim.log
	grep -q "^PASS ram_sp" $(OBS_RAM_BUILD)/sim.log
