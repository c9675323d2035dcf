`ifndef OZK_TB_REVIEW_TASKS_SVH
`define OZK_TB_REVIEW_TASKS_SVH

  // first set of a test: IDENTIFY with a margin of 0 dB, which must commit
  task automatic commit_first_set(input string where, output real live_db, output real cand_db);
    err_e result;
    logic [31:0] status;
    logic [31:0] live_err;
    logic [31:0] live_ref;
    logic [31:0] cand_err;
    logic [31:0] cand_ref;
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    if (result != ERR_NONE) begin
      fail($sformatf("%s: IDENTIFY ended with code %0d", where, result));
      finish("no committed set to start from");
    end
    chain_status(status);
    if (sel_e'(status[1:0]) == SEL_BYPASS) begin
      fail($sformatf("%s: no bank live after IDENTIFY", where));
      finish("no committed set to start from");
    end
    reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), live_err);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), live_ref);
    reg_read(chain_reg(chain, CH_NMSE_CAND_ERR), cand_err);
    reg_read(chain_reg(chain, CH_NMSE_CAND_REF), cand_ref);
    live_db = nmse_db(live_err, live_ref);
    cand_db = nmse_db(cand_err, cand_ref);
    info({where, "_status"}, $sformatf("%h", status));
    info({where, "_nmse"}, $sformatf("%.2f %.2f", live_db, cand_db));
  endtask

  // noise energy and verified peaks that the sequencer keeps for the decision
  task automatic read_decision_state(input string prefix);
    logic [31:0] noise;
    logic [31:0] peak0;
    logic [31:0] peak1;
    reg_read(chain_reg(chain, CH_NOISE_ENERGY), noise);
    reg_read(chain_reg(chain, CH_PEAK_BANK0), peak0);
    reg_read(chain_reg(chain, CH_PEAK_BANK1), peak1);
    info({prefix, "noise_energy"}, $sformatf("%h", noise));
    info({prefix, "bank_peaks"}, $sformatf("%0d %0d", peak0, peak1));
  endtask

  // waits until no enable, disable, trial or change is outstanding
  task automatic wait_selection_settled(input int limit, output logic [31:0] status);
    int waited;
    waited = 0;
    forever begin
      chain_status(status);
      if (!status[19] && !status[15] && !status[16] && status[13:12] == TRIAL_IDLE && !status[21]) break;
      if (waited >= limit) begin
        fail($sformatf("selection not settled %0d clocks after the job, CH_STATUS %h", limit, status));
        break;
      end
      repeat (16) @(posedge clk);
      waited += 16;
    end
  endtask

  // DAC pairs of the chain that equal their input pair, over the given clocks
  task automatic count_bypass_pairs(input int clocks, output int equal, output int compared);
    pair_t history[64];
    bit valid_history[64];
    equal = 0;
    compared = 0;
    for (int n = 0; n < clocks + ACT_LATENCY; n++) begin
      @(negedge clk);
      history[cycle%64] = tx_pair[chain];
      valid_history[cycle%64] = tx_valid[chain];
      if (n >= ACT_LATENCY && dac_valid[chain] && valid_history[(cycle-ACT_LATENCY)%64]) begin
        compared++;
        if (dac_pair[chain] == history[(cycle-ACT_LATENCY)%64]) equal++;
      end
    end
  endtask

  // traffic of the chain scaled from the file contents
  pair_t traffic_original[$];

  task automatic scale_traffic(input real scale);
    pair_t pair;
    if (traffic_original.size() == 0) traffic_original = driver[chain].samples;
    foreach (traffic_original[p]) begin
      pair = traffic_original[p];
      for (int lane = 0; lane < 2; lane++) begin
        pair[lane].i = sample_t'(int'($floor(real'(traffic_original[p][lane].i) * scale + 0.5)));
        pair[lane].q = sample_t'(int'($floor(real'(traffic_original[p][lane].q) * scale + 0.5)));
      end
      driver[chain].samples[p] = pair;
    end
    info("traffic_scale", $sformatf("%.6f %0d", scale, cycle));
  endtask

  function automatic real traffic_peak();
    real peak;
    real magnitude;
    peak = 0.0;
    foreach (traffic_original[p]) begin
      for (int lane = 0; lane < 2; lane++) begin
        magnitude = $sqrt(real'(traffic_original[p][lane].i) ** 2 + real'(traffic_original[p][lane].q) ** 2);
        if (magnitude > peak) peak = magnitude;
      end
    end
    return peak;
  endfunction

  // NMSE of the PA output against the chain input at the forward latency,
  // from the plant itself and free of ORx noise
  task automatic pa_nmse(input int clocks, output real nmse);
    pair_t history[64];
    real error;
    real power;
    real x_re;
    real x_im;
    error = 0.0;
    power = 0.0;
    for (int n = 0; n < clocks + ACT_LATENCY + 1; n++) begin
      @(negedge clk);
      history[cycle%64] = tx_pair[chain];
      if (n >= ACT_LATENCY + 1) begin
        for (int lane = 0; lane < 2; lane++) begin
          x_re = real'(history[(cycle-ACT_LATENCY-1)%64][lane].i) / 32768.0;
          x_im = real'(history[(cycle-ACT_LATENCY-1)%64][lane].q) / 32768.0;
          error += (u_plant.pa_re[chain][lane] - x_re) ** 2 + (u_plant.pa_im[chain][lane] - x_im) ** 2;
          power += x_re ** 2 + x_im ** 2;
        end
      end
    end
    nmse = 10.0 * $log10(error / power);
  endtask

`endif
