  // Drift tracking of track_drift at a lower ORx SNR, with the same
  // identification, drift, rounds and limits. The verification captures of
  // each round then carry the noise of a single live shot.
  task automatic test_track_snr(input real snr_db);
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

    bring_up(2048, 3, 6, 1'b0, 1'b1, snr_db, 40, 1.0);
    tracing = 1'b0;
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

    finish($sformatf({"ORx SNR %.0f dB: closed loop %.1f dB after IDENTIFY; drift %.1f dB %.1f deg to %.1f dB, ",
                      "commanded TRACK (mu 1) rounds%s dB; drift to %.1f dB, timer TRACK rounds%s dB; ",
                      "limit %0d rounds to within %.1f dB"},
                     snr_db, before_db, DRIFT_GAIN_DB, DRIFT_PHASE_DEG, drifted_db, command_history,
                     second_db, timer_history, TRACK_ROUNDS, TRACK_RESTORE_DB), 1'b0);
  endtask
