  // TRACK whose slot strobes stop once its fit has started. No candidate can
  // win, so the five flips of the pooled segments and the rollback all wait
  // for the strobe timeout, and the job must still end with the live set back
  // in place.
  localparam int STOPPED_STROBE_TIMEOUT = 20000;
  localparam int TRACK_FLIPS = 6;

  task automatic test_track_timeout();
    err_e result;
    logic [31:0] timeouts_before;
    logic [31:0] timeouts_after;
    longint unsigned stopped_cycle;
    int count;

    bring_up(2048, 0, 2, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    reg_write(REG_STROBE_TIMEOUT, 32'(STOPPED_STROBE_TIMEOUT));
    commit_reference();
    tracing = 1'b0;
    reg_write(REG_MARGIN, 32'hFFFF);
    keep_chain();
    reg_read(chain_reg(chain, CH_TIMEOUT_COUNT), timeouts_before);

    strobe_stop_phase = int'(PHASE_SOLVE);
    strobes_stopped = 1'b0;
    fork
      stop_strobes();
    join_none
    clear_hooks();
    start_job(JOB_TRACK, chain);
    fork
      begin
        wait (strobes_stopped);
        stopped_cycle = cycle;
      end
    join_none
    wait_job((TRACK_FLIPS + 2) * STOPPED_STROBE_TIMEOUT + 100000, 1'b1, result);
    strobe_stop_phase = -1;
    reg_read(chain_reg(chain, CH_TIMEOUT_COUNT), timeouts_after);
    info("track_timeout", $sformatf("%0d %0d %0d %0d %0d", result, stopped_cycle, job_end_cycle,
                                    timeouts_before, timeouts_after));

    if (!strobes_stopped) fail("PHASE_SOLVE never seen, strobes not stopped");
    if (result != ERR_NOT_BETTER) fail($sformatf("TRACK ended with code %0d, expected ERR_NOT_BETTER", result));
    if (!last_irq_status[IRQ_JOB_ERROR]) fail("no JOB_ERROR interrupt");
    read_log();
    count = 0;
    foreach (log_entries[n]) if (log_entries[n].code == ERR_NOT_BETTER) count++;
    if (count != 1 || !log_has(ERR_NOT_BETTER, PHASE_DECIDE)) begin
      fail($sformatf("%0d ERR_NOT_BETTER log entries, expected one in PHASE_DECIDE", count));
    end
    if (timeouts_after - timeouts_before != TRACK_FLIPS) begin
      fail($sformatf("CH_TIMEOUT_COUNT moved by %0d, expected %0d (five segment flips and the rollback)",
                     timeouts_after - timeouts_before, TRACK_FLIPS));
    end

    // strobes back, then the chain must be as before the job
    driver[chain].slot_count = 0;
    driver[chain].slot_pairs = 64;
    expect_chain_kept("track_timeout", 1'b1);
    finish($sformatf("TRACK code %0d, %0d strobe timeouts, job ended %0d clocks after the strobes stopped",
                     result, timeouts_after - timeouts_before, job_end_cycle - stopped_cycle));
  endtask
