  localparam real COLUMN_PA_SATURATION = 2.0;

  // identification with the signal's peak at full scale or backed off
  task automatic test_column_scale(input real backoff_db);
    err_e result;
    logic [31:0] status;
    logic [31:0] word;
    real peak;
    real magnitude;
    real scale;
    real value_i;
    real value_q;

    estimate_bring_up(2048, 3, 6, 1'b1, 40.0, 43, 0.37, 0.83, -47.0);
    set_estimate(6, 3, 11, 1'b1);

    // At the default saturation of 0.8 no predistorter gets full-scale peaks
    // through the PA (a -35 dB floor), so it is raised to leave the fit to judge.
    foreach (u_plant.pa[c]) u_plant.pa[c].saturation = COLUMN_PA_SATURATION;
    info("pa_saturation", $sformatf("%.3f", COLUMN_PA_SATURATION));

    // rescale the traffic file so its largest magnitude sits backoff_db below 32767
    peak = 0.0;
    foreach (driver[chain].samples[p]) begin
      for (int lane = 0; lane < 2; lane++) begin
        value_i = real'(driver[chain].samples[p][lane].i);
        value_q = real'(driver[chain].samples[p][lane].q);
        magnitude = $sqrt(value_i * value_i + value_q * value_q);
        if (magnitude > peak) peak = magnitude;
      end
    end
    scale = 32767.0 / peak * $pow(10.0, -backoff_db / 20.0);
    foreach (driver[chain].samples[p]) begin
      for (int lane = 0; lane < 2; lane++) begin
        value_i = real'(driver[chain].samples[p][lane].i) * scale;
        value_q = real'(driver[chain].samples[p][lane].q) * scale;
        driver[chain].samples[p][lane].i = 16'(int'($floor(value_i + 0.5)));
        driver[chain].samples[p][lane].q = 16'(int'($floor(value_q + 0.5)));
      end
    end
    u_plant.orx.signal_rms = u_plant.orx.signal_rms * scale;
    info("backoff_db", $sformatf("%.1f", backoff_db));
    info("scale", $sformatf("%.6f", scale));

    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(600000, 1'b1, result);
    info("result", $sformatf("%0d", result));
    read_log();
    read_estimate("");
    if (result != ERR_NONE) fail($sformatf("IDENTIFY ended with code %0d", result));
    chain_status(status);
    if (bank_state_e'(status[5:4]) != BANK_COMMITTED) fail("bank 0 is not committed");
    read_nmse("");

    reg_read(REG_CORR_SAT_COUNT, word);
    info("corr_sat_count", $sformatf("%0d", word[15:0]));

    tracing = 1'b1;
    run_traffic(2 * samples, "traffic");
    tracing = 1'b0;
    finish($sformatf("peak %.1f dB below full scale, scale %.4f, IDENTIFY code %0d, estimate %0d + %.4f",
                     backoff_db, scale, result, estimate_delay, estimate_frac), 1'b1);
  endtask
