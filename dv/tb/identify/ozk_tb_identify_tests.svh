  // one identification, closed loop scored afterwards
  task automatic test_identify(input bit gain_law);
    err_e result;
    logic [31:0] status;
    bring_up(2048, 3, 6, gain_law, 1'b1, 40.0, 40, 1.0);
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info("result", $sformatf("%0d", result));
    info("job_clocks", $sformatf("%0d", last_job_clocks));
    if (result != ERR_NONE) fail($sformatf("IDENTIFY ended with code %0d", result));
    if (!last_irq_status[IRQ_JOB_DONE]) fail("IDENTIFY raised no JOB_DONE");
    expect_idle_chain(SEL_BANK0, "after");
    chain_status(status);
    if (bank_state_e'(status[5:4]) != BANK_COMMITTED) fail("bank 0 is not committed");
    read_nmse("");

    run_traffic(2 * samples, "traffic");
    tracing = 1'b0;
    dump_capture(CAP_MEM_REF, samples, "ref.txt");
    dump_capture(CAP_MEM_OBS0, samples, "obs0.txt");
    dump_capture(CAP_MEM_OBS1, samples, "obs1.txt");
    dump_capture(CAP_MEM_PLAY0, samples, "play0.txt");
    dump_capture(CAP_MEM_PLAY1, samples, "play1.txt");
    dump_theta(chain, 0, "theta0.txt");
    finish($sformatf("IDENTIFY code %0d in %0d clocks", result, last_job_clocks), 1'b1);
  endtask

  // committed LUTs read back during the verification capture, then traffic
  task automatic test_bitexact();
    err_e result;
    bring_up(2048, 3, 6, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    clear_hooks();
    lut_pending = 1'b1;
    lut_path = "lut.txt";
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info("result", $sformatf("%0d", result));
    if (result != ERR_NONE) fail($sformatf("IDENTIFY ended with code %0d", result));
    if (lut_pending) fail("the job never showed PHASE_VERIFY, LUTs not read");
    else if (!lut_read_in_verify) fail("LUT read back did not finish inside PHASE_VERIFY");
    expect_idle_chain(SEL_BANK0, "after");

    run_traffic(2 * samples, "traffic");
    tracing = 1'b0;
    dump_theta(chain, 0, "theta0.txt");
    dump_capture(CAP_MEM_REF, samples, "ref.txt");
    finish($sformatf("IDENTIFY code %0d in %0d clocks", result, last_job_clocks), 1'b1);
  endtask

  task automatic test_selection();
    test_bitexact();
  endtask

  task automatic expect_theta(input logic [31:0] saved[64], input int bank, input string where);
    logic [31:0] after[64];
    int changed;
    read_theta(chain, bank, after);
    changed = 0;
    foreach (after[n]) if (after[n] !== saved[n]) changed++;
    if (changed != 0) fail($sformatf("%s: %0d theta words of bank %0d changed", where, changed, bank));
  endtask

  task automatic test_rollback();
    err_e result;
    logic [31:0] status;
    logic [31:0] theta[64];
    int mismatches;
    real cand;
    real live;
    bring_up(2048, 1, 6, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    if (result != ERR_NONE) fail($sformatf("first IDENTIFY ended with code %0d", result));
    expect_idle_chain(SEL_BANK0, "first");
    read_theta(chain, 0, theta);
    repeat (64) @(posedge clk);
    record_period(samples / 2);
    read_log();

    reg_write(REG_MARGIN, 32'hFFFF);
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info("result", $sformatf("%0d", result));
    read_nmse("");
    if (result != ERR_NOT_BETTER) fail($sformatf("second IDENTIFY ended with code %0d", result));
    if (!last_irq_status[IRQ_JOB_ERROR]) fail("rollback raised no JOB_ERROR");
    read_log();
    if (!log_has(ERR_NOT_BETTER, PHASE_DECIDE)) fail("no ERR_NOT_BETTER log entry in PHASE_DECIDE");
    expect_idle_chain(SEL_BANK0, "rollback");
    chain_status(status);
    if (bank_state_e'(status[5:4]) != BANK_COMMITTED) fail("bank 0 is no longer committed");
    if (bank_state_e'(status[7:6]) == BANK_COMMITTED) fail("the rejected candidate is committed");
    expect_theta(theta, 0, "rollback");
    repeat (64) @(posedge clk);
    compare_period("rollback", mismatches);
    finish($sformatf("code %0d, %0d log entries, %0d traffic pairs changed", result,
                     log_entries.size(), mismatches), 1'b0);
  endtask

  // Steps from the model's file, or from the step bound where CH_LOOP_GAIN
  // holds a Jmax. A step that ends at or below 2/Jmax after its halvings must
  // converge, a step the model aborts must end the job.
  task automatic test_diverge();
    detection_t steps[$];
    detection_t expected;
    bit known;
    err_e result;
    logic [31:0] status;
    logic [31:0] step_after;
    logic [31:0] theta[64];
    int reruns;
    int first_rerun;
    string figures;
    real nmse;
    real settled;
    int live_bank;
    logic [31:0] cand_err;
    logic [31:0] cand_ref;
    read_detections("diverge.txt", steps);
    bring_up(2048, 2, 5, 1'b0, 1'b0, 60.0, 40, 1.5);

    // A PA gain of 1.6 puts 5/Jmax inside the Q3.13 step register. The
    // memoryless gains scale with it exactly.
    foreach (u_plant.pa[c]) u_plant.pa[c].gain = DIVERGE_PA_GAIN;
    pa_small_gain = pa_small_gain * DIVERGE_PA_GAIN;
    j_max = j_max * DIVERGE_PA_GAIN;
    reg_write(REG_ILC_INIT_GAIN, 32'(int'($floor(STEP_ONE / pa_small_gain + 0.5))));
    info("jmax_scaled", $sformatf("%.9f", j_max));
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    relax_norm_limit();
    figures = "";
    foreach (steps[n]) begin
      write_step(chain, steps[n].factor / j_max);
      bound_expectation(steps[n], expected, known);
      if (!known) fail($sformatf("%.1f/Jmax: CH_LOOP_GAIN halves the step, which diverge.txt does not cover",
                                 steps[n].factor));
      steps[n] = expected;
      chain_status(status);
      live_bank = int'(status[1:0]) - 1;
      if (live_bank >= 0) read_theta(chain, live_bank, theta);
      read_log();
      clear_hooks();
      start_job(JOB_IDENTIFY, chain);
      wait_job(300000, 1'b1, result);
      count_update_reruns(5, reruns, first_rerun);
      read_log();
      reg_read(chain_reg(chain, CH_ALIGN_STEP), step_after);
      reg_read(chain_reg(chain, CH_NMSE_CAND_ERR), cand_err);
      reg_read(chain_reg(chain, CH_NMSE_CAND_REF), cand_ref);
      nmse = nmse_db(cand_err, cand_ref);
      info("diverge", $sformatf("%.1f %0d %0d %0d %.2f %h", steps[n].factor, result, reruns, first_rerun,
                                nmse, step_after));
      figures = {figures, $sformatf(" %.1f/Jmax: code %0d, %0d reruns (iteration %0d), NMSE %.1f dB;",
                                    steps[n].factor, result, reruns, first_rerun, nmse)};
      if (reruns != steps[n].reruns || first_rerun != steps[n].first) begin
        fail($sformatf("%.1f/Jmax: %0d update reruns first in iteration %0d, model %0d in iteration %0d",
                       steps[n].factor, reruns, first_rerun, steps[n].reruns, steps[n].first));
      end
      settled = steps[n].factor / real'(1 << steps[n].reruns);
      if (steps[n].aborted) begin
        if (result != ERR_DIVERGED) fail($sformatf("%.1f/Jmax: IDENTIFY ended with code %0d", steps[n].factor, result));
        if (!log_has(ERR_DIVERGED)) fail($sformatf("%.1f/Jmax: no ERR_DIVERGED log entry", steps[n].factor));
        if (!last_irq_status[IRQ_JOB_ERROR]) fail("divergence raised no JOB_ERROR");
        expect_idle_chain(sel_e'(status[1:0]), "diverged");
        if (live_bank >= 0) expect_theta(theta, live_bank, "diverged");
      end else begin
        if (result == ERR_DIVERGED || log_has(ERR_DIVERGED)) begin
          fail($sformatf("%.1f/Jmax: divergence logged, the model does not abort", steps[n].factor));
        end
        if (settled < 2.0) begin
          if (result != ERR_NONE && result != ERR_NOT_BETTER) begin
            fail($sformatf("%.1f/Jmax: IDENTIFY ended with code %0d", steps[n].factor, result));
          end
          if (nmse > -35.0) fail($sformatf("%.1f/Jmax: candidate NMSE %.1f dB, not converged", steps[n].factor, nmse));
        end
      end
    end
    finish(figures, 1'b0);
  endtask

  // every phase is aborted in turn, after one reference run that commits
  task automatic test_abort();
    err_e result;
    logic [31:0] status;
    logic [31:0] theta[64];
    logic [31:0] word;
    bit reference_seen[16];
    int reference_clocks;
    int mismatches;
    int aborted;
    int missed;
    string figures;
    int position;
    int ref_i[2];
    int ref_q[2];
    pair_t ref_pair;
    int found;
    int owned;
    bit job_seen;
    real bypass_nmse;
    real cand_nmse;
    logic [31:0] live_err;
    logic [31:0] live_ref;
    logic [31:0] cand_err;
    logic [31:0] cand_ref;

    bring_up(2048, 0, 4, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(200000, 1'b1, result);
    if (result != ERR_NONE) fail($sformatf("reference IDENTIFY ended with code %0d", result));
    reference_seen = phase_seen;
    reference_clocks = int'(last_job_clocks);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), live_err);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), live_ref);
    bypass_nmse = nmse_db(live_err, live_ref);
    expect_idle_chain(SEL_BANK0, "reference");
    read_theta(chain, 0, theta);
    repeat (64) @(posedge clk);
    record_period(samples / 2);
    read_log();

    // abort in each phase the reference run went through
    aborted = 0;
    missed = 0;
    figures = "aborted in phases";
    for (int phase = PHASE_REF; phase <= PHASE_RESTORE; phase++) begin
      if (!reference_seen[phase]) continue;
      clear_hooks();
      abort_phase = phase;
      start_job(JOB_IDENTIFY, chain);
      wait_job(200000, 1'b1, result);
      read_log();
      if (abort_phase >= 0) begin
        missed++;
        fail($sformatf("phase %0d never seen, ABORT not sent, code %0d", phase, result));
        continue;
      end
      aborted++;
      figures = {figures, $sformatf(" %0d", phase)};

      // From the decision on, the job may finish before its next safe point.
      if (phase >= PHASE_DECIDE) begin
        if (result != ERR_ABORTED && result != ERR_NONE && result != ERR_NOT_BETTER) begin
          fail($sformatf("ABORT in phase %0d: code %0d", phase, result));
        end
        chain_status(status);
        if (status[13:12] != TRIAL_IDLE || status[21]) fail($sformatf("ABORT in phase %0d: chain not idle", phase));
        continue;
      end
      if (result != ERR_ABORTED) fail($sformatf("ABORT in phase %0d: code %0d", phase, result));
      if (!last_irq_status[IRQ_JOB_ERROR]) fail($sformatf("ABORT in phase %0d: no JOB_ERROR", phase));
      if (!log_has(ERR_ABORTED)) fail($sformatf("ABORT in phase %0d: no ERR_ABORTED entry", phase));
      expect_idle_chain(SEL_BANK0, $sformatf("abort_%0d", phase));
      chain_status(status);
      if (bank_state_e'(status[5:4]) != BANK_COMMITTED) fail("bank 0 is no longer committed");
      expect_theta(theta, 0, $sformatf("ABORT in phase %0d", phase));
      repeat (64) @(posedge clk);
      compare_period($sformatf("after ABORT in phase %0d", phase), mismatches);
    end
    info("aborted", $sformatf("%0d", aborted));

    // a command while busy is refused, logged, and the job goes on
    clear_hooks();
    busy_phase = PHASE_CAPTURE;
    start_job(JOB_IDENTIFY, chain);
    wait_job(200000, 1'b1, result);
    read_log();
    if (!busy_sent) fail("busy command not sent");
    if (!log_has(ERR_BUSY)) fail("command while busy not logged with ERR_BUSY");
    if (result != ERR_NONE && result != ERR_NOT_BETTER) fail($sformatf("busy run ended with code %0d", result));

    // capture window reads back to back during an identification
    clear_hooks();
    window_reads = 1'b1;
    u_apb.worst_waits = 0;
    start_job(JOB_IDENTIFY, chain);
    wait_job(200000, 1'b1, result);
    window_reads = 1'b0;
    read_log();
    info("window_reads", $sformatf("%0d %0d %0d %0d", window_count, u_apb.worst_waits,
                                   last_job_clocks, reference_clocks));
    if (result != ERR_NONE && result != ERR_NOT_BETTER) fail($sformatf("window-read run ended with code %0d", result));
    if (u_apb.worst_waits > 14) fail($sformatf("capture read took %0d wait states", u_apb.worst_waits));
    if (real'(last_job_clocks) > 1.1 * real'(reference_clocks)) begin
      fail($sformatf("identification took %0d clocks under window reads, %0d without",
                     last_job_clocks, reference_clocks));
    end
    figures = {figures, $sformatf("; %0d window reads, worst %0d waits, %0d clocks against %0d",
                                  window_count, u_apb.worst_waits, last_job_clocks, reference_clocks)};

    // a timer MONITOR on another chain between REF_CAPTURE and IDENTIFY
    driver[1].source = SOURCE_RANDOM;
    driver[1].amplitude = 6000;
    driver[1].valid_percent = 100;
    write_datapath(1);
    reg_write(chain_reg(1, CH_ALIGN_DELAY), 32'h8000_0000 | 32'(align_delay));
    clear_hooks();
    start_job(JOB_REF_CAPTURE, chain);
    wait_job(50000, 1'b1, result);
    if (result != ERR_NONE) fail($sformatf("REF_CAPTURE ended with code %0d", result));
    read_log();
    reg_write(REG_TIMER_INTERVAL, 32'd3000);
    reg_write(REG_AUTO_CTRL, 32'h0000_0202);
    job_seen = 1'b0;
    for (int n = 0; n < 2000; n++) begin
      reg_read(REG_JOB_STATUS, word);
      if (word[0] && word[9:8] == 2'd1) job_seen = 1'b1;
      repeat (8) @(posedge clk);
    end
    reg_write(REG_AUTO_CTRL, 32'h0);
    do begin
      reg_read(REG_JOB_STATUS, word);
      repeat (8) @(posedge clk);
    end while (word[0]);
    reg_write(REG_IRQ_STATUS, 32'hF);
    read_log();
    found = 0;
    for (int n = 0; n < 2; n++) read_sample(CAP_MEM_REF, n, ref_i[n], ref_q[n]);
    ref_pair = {16'(ref_i[1]), 16'(ref_q[1]), 16'(ref_i[0]), 16'(ref_q[0])};
    foreach (driver[chain].samples[p]) if (driver[chain].samples[p] == ref_pair) found++;
    info("ref_kept", $sformatf("%0d %0d", found, job_seen));
    if (found == 0) fail("REF no longer holds chain 0 traffic after the timer jobs");
    clear_hooks();
    start_job(JOB_IDENTIFY, chain, 1'b1);
    wait_job(200000, 1'b1, result);
    read_log();
    if (result != ERR_NONE && result != ERR_NOT_BETTER) fail($sformatf("IDENTIFY with USE_REF ended with code %0d", result));
    figures = {figures, $sformatf("; timer job on chain 1 %0s, REF kept %0d", job_seen ? "ran" : "never ran", found)};

    // an APB load, a timer TRACK, then VERIFY of the load
    driver[1].source = SOURCE_IDLE;
    chain_status(status);
    for (int k = 0; k < BRANCHES; k++) begin
      for (int node = 0; node < LUT_NODES; node++) begin
        reg_write(WIN_LUT_BASE + 16'(chain * 'h1000 + k * 'h100 + node * 4), k == 0 ? 32'h2000_0000 : 32'h0);
      end
    end
    reg_write(REG_AUTO_CTRL, 32'h0000_0101);
    repeat (12000) @(posedge clk);
    reg_write(REG_AUTO_CTRL, 32'h0);
    do begin
      reg_read(REG_JOB_STATUS, word);
      repeat (8) @(posedge clk);
    end while (word[0]);
    reg_write(REG_IRQ_STATUS, 32'hF);
    read_log();
    owned = 0;
    foreach (log_entries[n]) if (log_entries[n].code == ERR_OWNED_STORE) owned++;

    // a commanded TRACK must be refused and keep the load as well
    clear_hooks();
    start_job(JOB_TRACK, chain);
    wait_job(100000, 1'b1, result);
    read_log();
    if (result != ERR_OWNED_STORE) fail($sformatf("TRACK over an APB load ended with code %0d", result));
    for (int node = 0; node < LUT_NODES; node++) begin
      reg_read(WIN_LUT_BASE + 16'(chain * 'h1000 + node * 4), word);
      if (word != 32'h2000_0000) begin
        fail($sformatf("loaded node %0d reads %h after the timer and commanded TRACK", node, word));
        break;
      end
    end
    clear_hooks();
    start_job(JOB_VERIFY, chain);
    wait_job(100000, 1'b1, result);
    read_log();
    reg_read(chain_reg(chain, CH_NMSE_CAND_ERR), cand_err);
    reg_read(chain_reg(chain, CH_NMSE_CAND_REF), cand_ref);
    cand_nmse = nmse_db(cand_err, cand_ref);
    if (result != ERR_NONE && result != ERR_NOT_BETTER) fail($sformatf("VERIFY ended with code %0d", result));
    if (cand_nmse < bypass_nmse - 2.0 || cand_nmse > bypass_nmse + 2.0) begin
      fail($sformatf("VERIFY scored %.1f dB, the loaded unity set should score near bypass %.1f dB",
                     cand_nmse, bypass_nmse));
    end
    figures = {figures, $sformatf("; timer TRACK logged %0d refusals, VERIFY code %0d at %.1f dB (bypass %.1f dB)",
                                  owned, result, cand_nmse, bypass_nmse)};
    finish(figures, 1'b0);
  endtask

  // Injects overrange on the ORx pair that should be the last of the second
  // repetition of the baseline capture. The DAC shows yd in bypass there, so
  // the playback index is known from the traffic file and REF sample 0.
  longint unsigned inject_cycle;
  bit inject_armed;

  task automatic track_baseline(input bit inject);
    int position[pair_t];
    int index;
    int ref_position;
    int last_index;
    longint unsigned start;
    inject_cycle = 0;
    inject_armed = 1'b0;
    foreach (driver[chain].samples[p]) position[driver[chain].samples[p]] = p;
    wait (ref0_valid);
    ref_position = position.exists(ref0_pair) ? position[ref0_pair] : -1;
    if (ref_position < 0) begin
      fail("REF sample 0 is not in the traffic file");
      return;
    end
    wait (phase_now >= PHASE_FIT);
    last_index = -1;
    forever begin
      @(negedge clk);
      index = -1;
      if (dac_valid[chain] && position.exists(dac_pair[chain])) begin
        index = 2 * ((position[dac_pair[chain]] - ref_position + samples / 2) % (samples / 2));
      end
      if (index == 0 && last_index != samples - 2) begin
        start = cycle - (ACT_LATENCY - 1);
        break;
      end
      last_index = index;
    end
    inject_cycle = start + 256 + (samples / 2 + 16) + samples / 2 - 1;
    info("baseline_start", $sformatf("%0d", start));
    info("inject_cycle", $sformatf("%0d", inject ? inject_cycle : 0));
    if (!inject) return;
    while (cycle + 1 < inject_cycle) @(posedge clk);
    inject_over <= 2'b10;
    @(posedge clk);
    inject_over <= 2'b00;
  endtask

  task automatic test_average();
    int delays[2] = '{40, 41};
    err_e result;
    string prefix;
    bring_up(2048, 2, 1, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    foreach (delays[n]) begin
      prefix = $sformatf("run%0d_", n);
      u_plant.orx.delay = delays[n];
      write_alignment(chain, 1.0 / j_max);
      info({prefix, "delay"}, $sformatf("%0d", align_delay));
      clear_hooks();
      ref0_pending = 1;
      abort_phase = PHASE_TRIAL;
      tracing = 1'b1;
      info({prefix, "first"}, $sformatf("%0d", cycle));
      fork
        track_baseline(n == 1);
      join_none
      start_job(JOB_IDENTIFY, chain);
      wait_job(200000, 1'b1, result);
      disable fork;
      info({prefix, "result"}, $sformatf("%0d", result));
      info({prefix, "last"}, $sformatf("%0d", cycle));
      read_log();
      if (abort_phase >= 0) fail("PHASE_TRIAL never seen, baseline capture not kept");
      read_nmse(prefix);
      tracing = 1'b0;
      dump_capture(CAP_MEM_REF, samples, {prefix, "ref.txt"});
      dump_capture(CAP_MEM_OBS0, samples, {prefix, "obs0.txt"});
      dump_capture(CAP_MEM_OBS1, samples, {prefix, "obs1.txt"});
      expect_idle_chain(SEL_BYPASS, {prefix, "after"});
    end
    finish("baseline captures with even and odd D dumped", 1'b1);
  endtask

  // full-size identification from the command to its interrupt, alignment estimated
  task automatic test_clocks();
    err_e result;
    longint unsigned clocks;
    real error;
    real expected;
    real gain_miss;
    estimate_bring_up(8192, 4, 8, 1'b1, 40.0, 43, 0.37, 0.83, -47.0);
    write_step(chain, 1.0 / j_max);
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(1000000, 1'b0, result);
    clocks = job_end_cycle - job_start_cycle;
    info("clocks", $sformatf("%0d %0d", clocks, last_job_clocks));
    if (result != ERR_NONE) fail($sformatf("IDENTIFY ended with code %0d", result));
    if (clocks > 800000) fail($sformatf("identification took %0d clocks", clocks));
    if (last_job_clocks > 800000) fail($sformatf("JOB_CLOCKS reads %0d", last_job_clocks));

    // estimate against the plant
    read_estimate("");
    expected = loop_delay(truth_tau);
    error = delay_error(expected);
    gain_miss = gain_error();
    if (!estimate_known) fail("CH_ALIGN_DELAY.KNOWN clear after the estimate");
    if ((error < 0.0 ? -error : error) > FRAC_LIMIT) begin
      fail($sformatf("estimated delay %0d + %.5f, plant %.5f, error %.5f samples", estimate_delay,
                     estimate_frac, expected, error));
    end
    if (gain_miss > GAIN_LIMIT) begin
      fail($sformatf("estimated c %.6f, %.6f is %.3f %% from the plant's", estimate_c_re,
                     estimate_c_im, 100.0 * gain_miss));
    end
    finish($sformatf("N = 8192, K = 8, L = 16: %0d clocks from command to interrupt (JOB_CLOCKS %0d), limit 800000; delay %0d + %.4f against %.4f (error %.4f), c %.3f %% from the plant",
                     clocks, last_job_clocks, estimate_delay, estimate_frac, expected, error,
                     100.0 * gain_miss), 1'b0);
  endtask
