  // The ORx runs at 60 dB SNR so that the verification capture of each round
  // resolves the residual of the track rather than the ORx noise.
  localparam int TRACK_ROUNDS = 4;
  localparam real TRACK_RESTORE_DB = 3.0;
  localparam real TRACK_DEGRADE_DB = 6.0;
  localparam real DRIFT_GAIN_DB = -0.2;
  localparam real DRIFT_PHASE_DEG = 1.0;
  localparam real DRIFT_TAU_SAMPLES = 16384.0;
  localparam int DRIFT_SETTLE_CLOCKS = 100000;
  localparam int LOOP_CLOCKS = 4096;
  localparam int TRACK_INTERVAL = 40000;

  sel_e tracked_live;

  task automatic track_rounds(input bit timer, input real target_db, output int rounds,
                              output real final_db, output string history);
    err_e result;
    int lag;
    logic [31:0] word;
    rounds = 0;
    final_db = 999.0;
    history = "";
    if (timer) begin
      reg_write(REG_TIMER_INTERVAL, 32'(TRACK_INTERVAL));
      reg_write(REG_AUTO_CTRL, 32'h0000_0101 << chain);
    end
    while (rounds < TRACK_ROUNDS) begin
      if (timer) begin
        wait_timer_job(JOB_TRACK, 3 * TRACK_INTERVAL, result);
      end else begin
        clear_hooks();
        start_job(JOB_TRACK, chain);
        wait_job(200000, 1'b1, result);
      end
      rounds++;
      read_log();
      if (result != ERR_NONE && result != ERR_NOT_BETTER) begin
        fail($sformatf("%s TRACK round %0d ended with code %0d", timer ? "timer" : "commanded",
                       rounds, result));
      end
      if (result == ERR_NONE) tracked_live = tracked_live == SEL_BANK0 ? SEL_BANK1 : SEL_BANK0;
      expect_idle_chain(tracked_live, $sformatf("track_%0d", rounds));

      // the window must not overlap the next timer visit
      repeat (64) @(posedge clk);
      measure_closed_loop(LOOP_CLOCKS, final_db, lag);
      reg_read(REG_JOB_STATUS, word);
      if (word[0]) fail($sformatf("a job started during the closed-loop window after round %0d", rounds));
      if (lag != 0) fail($sformatf("round %0d: closed loop best at lag %0d", rounds, lag));
      info("track_round", $sformatf("%0d %0d %0d %.2f", timer, rounds, result, final_db));
      history = {history, $sformatf(" %.1f", final_db)};
      if (final_db <= target_db) break;
    end
    if (timer) begin
      reg_write(REG_AUTO_CTRL, 32'h0);
      wait_sequencer_idle();
    end
  endtask

  // A PA gain of 2 puts the loop gain near 2, where a tracking pass that
  // writes e instead of gamma times e no longer shrinks the error. The small
  // signal gains scale with the PA gain exactly.
  task automatic test_track_drift(input real pa_gain);
    err_e result;
    logic [31:0] status;
    real before_db;
    real drifted_db;
    real command_db;
    real second_db;
    real timer_db;
    int lag;
    int command_rounds;
    int timer_rounds;
    string command_history;
    string timer_history;

    bring_up(2048, 3, 6, 1'b0, 1'b1, 60.0, 40, 1.0);
    tracing = 1'b0;
    if (pa_gain != 1.0) begin
      foreach (u_plant.pa[c]) u_plant.pa[c].gain = pa_gain;
      pa_small_gain = pa_small_gain * pa_gain;
      j_max = j_max * pa_gain;
      reg_write(REG_ILC_INIT_GAIN, 32'(int'($floor(STEP_ONE / pa_small_gain + 0.5))));
      write_step(chain, 1.0 / j_max);
      info("jmax_scaled", $sformatf("%.9f", j_max));
    end
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    if (result != ERR_NONE) fail($sformatf("IDENTIFY ended with code %0d", result));
    chain_status(status);
    tracked_live = sel_e'(status[1:0]);
    if (tracked_live == SEL_BYPASS) fail("no set is live after IDENTIFY");
    repeat (256) @(posedge clk);
    measure_closed_loop(LOOP_CLOCKS, before_db, lag);
    if (lag != 0) fail($sformatf("after IDENTIFY the closed loop is best at lag %0d", lag));
    info("closed_before", $sformatf("%.2f", before_db));

    // first drift, tracked on command
    u_plant.pa[chain].drift(DRIFT_GAIN_DB, DRIFT_PHASE_DEG, DRIFT_TAU_SAMPLES);
    repeat (DRIFT_SETTLE_CLOCKS) @(posedge clk);
    measure_closed_loop(LOOP_CLOCKS, drifted_db, lag);
    info("closed_drifted", $sformatf("%.2f", drifted_db));
    if (drifted_db < before_db + TRACK_DEGRADE_DB) begin
      fail($sformatf("drift degraded the closed loop only from %.1f to %.1f dB", before_db, drifted_db));
    end
    reg_write(REG_TRACK_MU, 32'h3F80_0000);
    track_rounds(1'b0, before_db + TRACK_RESTORE_DB, command_rounds, command_db, command_history);
    if (command_db > before_db + TRACK_RESTORE_DB) begin
      fail($sformatf("commanded TRACK left %.1f dB after %0d rounds, %.1f dB before drift",
                     command_db, command_rounds, before_db));
    end

    // second drift, tracked by the interval timer
    u_plant.pa[chain].drift(2.0 * DRIFT_GAIN_DB, 2.0 * DRIFT_PHASE_DEG, DRIFT_TAU_SAMPLES);
    repeat (DRIFT_SETTLE_CLOCKS) @(posedge clk);
    measure_closed_loop(LOOP_CLOCKS, second_db, lag);
    info("closed_drifted2", $sformatf("%.2f", second_db));
    if (second_db < command_db + TRACK_DEGRADE_DB) begin
      fail($sformatf("second drift degraded the closed loop only from %.1f to %.1f dB", command_db,
                     second_db));
    end
    track_rounds(1'b1, before_db + TRACK_RESTORE_DB, timer_rounds, timer_db, timer_history);
    if (timer_db > before_db + TRACK_RESTORE_DB) begin
      fail($sformatf("timer TRACK left %.1f dB after %0d rounds, %.1f dB before drift",
                     timer_db, timer_rounds, before_db));
    end

    finish($sformatf({"PA gain %.1f, gamma %.3f: closed loop %.1f dB after IDENTIFY; drift %.1f dB %.1f deg to %.1f dB, ",
                      "commanded TRACK (mu 1) rounds%s dB; drift to %.1f dB, timer TRACK rounds%s dB; ",
                      "limit %0d rounds to within %.1f dB"},
                     pa_gain, 1.0 / j_max, before_db, DRIFT_GAIN_DB, DRIFT_PHASE_DEG, drifted_db, command_history, second_db,
                     timer_history, TRACK_ROUNDS, TRACK_RESTORE_DB), 1'b0);
  endtask
