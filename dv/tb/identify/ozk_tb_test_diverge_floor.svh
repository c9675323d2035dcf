  // linear law at gamma = 1.0 on the PA with memory, converged into the ORx noise

  localparam int FLOOR_JOBS = 3;
  localparam int FLOOR_ITERATIONS = 8;
  localparam int FLOOR_LOG2_L = 4;

  // every setting the case leaves at its reset value
  string floor_reset_registers[] = '{
      "ILC_STEP",
      "ILC_RHO",
      "ILC_INIT_GAIN",
      "ILC_AMP_THRESHOLD",
      "ILC_PA_MAX",
      "CAP_SETTLE",
      "CAP_WATCHDOG",
      "CAP_REJECT_LIMIT",
      "CAP_BLANK_THRESHOLD",
      "CAP_SLIP_COHERENCE",
      "SOLVER_LOADING",
      "SOLVER_COND_LIMIT",
      "SOLVER_NORM_LIMIT",
      "MARGIN",
      "PEAK_TOLERANCE",
      "CH0_PEAK_LIMIT",
      "CH0_LOOP_GAIN"
  };

  task automatic expect_reset_register(input string name, output logic [31:0] value);
    int found;
    found = -1;
    foreach (registers[r]) if (registers[r].name == name) found = r;
    value = '0;
    if (found < 0) begin
      fail($sformatf("%s is not in the register table", name));
      return;
    end
    reg_read(registers[found].addr, value);
    info("reset", $sformatf("%s %h", name, value));
    if (value !== (registers[found].reset & registers[found].read_mask)) begin
      fail($sformatf("%s reads 0x%08h before the jobs, reset value 0x%08h", name, value,
                     registers[found].reset & registers[found].read_mask));
    end
  endtask

  // N of 1,024 plays the first half of the 2,048-sample signal
  task automatic test_diverge_floor(input int floor_samples);
    err_e result;
    logic [31:0] value;
    logic [31:0] rho;
    logic [31:0] cand_err;
    logic [31:0] cand_ref;
    int reruns;
    int first_rerun;
    int diverged;
    int flagged;
    real nmse;
    string figures;

    chain = 0;
    open_files();
    configure_plant(1'b1, 40.0, 40, 0.3, 0.9, 30.0);
    load_signal(floor_samples == 1024 ? 2048 : floor_samples, 1'b1);
    samples = floor_samples;
    tracing = 1'b0;
    repeat (200) @(posedge clk);

    build_register_table();
    foreach (floor_reset_registers[n]) begin
      expect_reset_register(floor_reset_registers[n], value);
      if (floor_reset_registers[n] == "ILC_RHO") rho = value;
    end

    reg_write(REG_IRQ_ENABLE, 32'h3);
`ifndef OZK_TB_SMALL
    write_datapath(chain);
`endif
    write_alignment(chain, 1.0);
    reg_read(chain_reg(chain, CH_ALIGN_STEP), value);
    if (value != 32'h2000) fail($sformatf("CH_ALIGN_STEP reads 0x%08h, expected 0x00002000", value));
    reg_write(REG_ILC_CTRL, 32'(FLOOR_ITERATIONS) | (32'd1 << 6) | (32'(FLOOR_LOG2_L) << 8) |
              (32'($clog2(floor_samples)) << 12));

    figures = $sformatf("N %0d, rho 0x%04h;", floor_samples, rho[15:0]);
    diverged = 0;
    flagged = 0;
    for (int job = 1; job <= FLOOR_JOBS; job++) begin
      read_log();
      clear_hooks();
      start_job(JOB_IDENTIFY, chain);
      wait_job(floor_samples == 1024 ? 400000 : 1600000, 1'b1, result);
      count_update_reruns(FLOOR_ITERATIONS, reruns, first_rerun);
      read_log();
      reg_read(chain_reg(chain, CH_NMSE_CAND_ERR), cand_err);
      reg_read(chain_reg(chain, CH_NMSE_CAND_REF), cand_ref);
      nmse = nmse_db(cand_err, cand_ref);
      info("floor", $sformatf("%0d %0d %0d %0d %.2f", job, result, reruns, first_rerun, nmse));
      figures = {figures, $sformatf(" job %0d: code %0d, %0d reruns (iteration %0d), candidate NMSE %.1f dB;",
                                    job, result, reruns, first_rerun, nmse)};

      if (result == ERR_DIVERGED || log_has(ERR_DIVERGED)) begin
        diverged++;
        fail($sformatf("IDENTIFY %0d of %0d ended with ERR_DIVERGED, last seen in phase %0d iteration %0d",
                       job, FLOOR_JOBS, phase_now, iteration_now));
      end else if (result != ERR_NONE && result != ERR_NOT_BETTER) begin
        fail($sformatf("IDENTIFY %0d of %0d ended with code %0d", job, FLOOR_JOBS, result));
      end

      // a halving is the first divergence detection, which a step below 2/Jmax must not raise
      if (reruns != 0) begin
        flagged++;
        fail($sformatf("IDENTIFY %0d of %0d reran its update pass in iteration %0d", job, FLOOR_JOBS,
                       first_rerun));
      end
      if (!phase_seen[PHASE_VERIFY]) fail($sformatf("IDENTIFY %0d never showed PHASE_VERIFY", job));
      chain_status(value);
      if (value[13:12] != TRIAL_IDLE) fail($sformatf("IDENTIFY %0d: trial state %0d", job, value[13:12]));
      if (value[21]) fail($sformatf("IDENTIFY %0d: a job still owns the chain", job));
    end
    finish($sformatf("%0d of %0d diverged, %0d halved;%s", diverged, FLOOR_JOBS, flagged, figures), 1'b0);
  endtask
