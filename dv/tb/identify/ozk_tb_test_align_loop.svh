  // closed loop after an IDENTIFY that estimates its own alignment
  task automatic test_align_loop(input real snr_db, input int log2_l);
    err_e result;
    logic [31:0] status;
    real error;

    estimate_bring_up(2048, log2_l, 6, 1'b1, snr_db, 43, 0.37, 0.83, -47.0);
    write_step(chain, 1.0 / j_max);
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(1500000, 1'b1, result);
    info("result", $sformatf("%0d", result));
    info("job_clocks", $sformatf("%0d", last_job_clocks));
    read_log();
    read_estimate("");
    error = delay_error(loop_delay(truth_tau));
    info("delay_error", $sformatf("%.6f", error));
    info("gain_error", $sformatf("%.6f", gain_error()));
    if (result != ERR_NONE) fail($sformatf("IDENTIFY ended with code %0d", result));
    if (!estimate_known) fail("KNOWN clear after the estimate");
    expect_idle_chain(SEL_BANK0, "after");
    chain_status(status);
    if (bank_state_e'(status[5:4]) != BANK_COMMITTED) fail("bank 0 is not committed");
    read_nmse("");

    tracing = 1'b1;
    run_traffic(2 * samples, "traffic");
    tracing = 1'b0;
    finish($sformatf("IDENTIFY code %0d in %0d clocks, estimate %0d + %.4f (error %.4f)", result,
                     last_job_clocks, estimate_delay, estimate_frac, error), 1'b1);
  endtask
