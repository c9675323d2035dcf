  // closed loop at the PA output

  // The PA output of the pair presented at the chain port in clock t is
  // sampled at the negative edge of clock t + ACT_LATENCY + 1, the plant's
  // true delay. Lags around it are scored too, so a test can see that the
  // true delay is the best one.
  localparam int LOOP_LAGS = 4;

  task automatic measure_closed_loop(input int clocks, output real zero_db, output int best_lag);
    int span;
    int total;
    real x_re[];
    real x_im[];
    real y_re[];
    real y_im[];
    real ref_sum;
    real err_sum;
    real best_sum;
    real d_re;
    real d_im;
    int gaps;

    span = 2 * (ACT_LATENCY + 1);
    total = clocks + ACT_LATENCY + 1 + LOOP_LAGS;
    x_re = new[2 * total];
    x_im = new[2 * total];
    y_re = new[2 * total];
    y_im = new[2 * total];
    gaps = 0;
    for (int n = 0; n < total; n++) begin
      @(negedge clk);
      if (n < clocks && !tx_valid[chain]) gaps++;
      for (int lane = 0; lane < 2; lane++) begin
        x_re[2*n+lane] = real'(tx_pair[chain][lane].i) / 32768.0;
        x_im[2*n+lane] = real'(tx_pair[chain][lane].q) / 32768.0;
        y_re[2*n+lane] = u_plant.pa_re[chain][lane];
        y_im[2*n+lane] = u_plant.pa_im[chain][lane];
      end
    end
    if (gaps != 0) fail($sformatf("closed loop: %0d invalid traffic pairs in the window", gaps));

    ref_sum = 0.0;
    for (int k = 0; k < 2 * clocks; k++) ref_sum += x_re[k] * x_re[k] + x_im[k] * x_im[k];
    best_lag = 0;
    best_sum = -1.0;
    zero_db = 999.0;
    for (int lag = -LOOP_LAGS; lag <= LOOP_LAGS; lag++) begin
      err_sum = 0.0;
      for (int k = 0; k < 2 * clocks; k++) begin
        d_re = y_re[k+span+lag] - x_re[k];
        d_im = y_im[k+span+lag] - x_im[k];
        err_sum += d_re * d_re + d_im * d_im;
      end
      if (best_sum < 0.0 || err_sum < best_sum) begin
        best_sum = err_sum;
        best_lag = lag;
      end
      if (lag == 0 && ref_sum > 0.0 && err_sum > 0.0) zero_db = 10.0 * $log10(err_sum / ref_sum);
    end
  endtask

  // waits for a job started by the interval timer and checks what it was
  task automatic wait_timer_job(input job_e job, input longint unsigned limit, output err_e result);
    wait_job(limit, 1'b0, result);
    if (job_e'(last_job_status[6:4]) != job) begin
      fail($sformatf("timer started job %0d, expected %0d", last_job_status[6:4], job));
    end
    if (int'(last_job_status[9:8]) != chain) begin
      fail($sformatf("timer visited chain %0d, expected %0d", last_job_status[9:8], chain));
    end
  endtask

  task automatic wait_sequencer_idle();
    logic [31:0] word;
    do begin
      reg_read(REG_JOB_STATUS, word);
      repeat (8) @(posedge clk);
    end while (word[0]);
    reg_write(REG_IRQ_STATUS, 32'hF);
  endtask

  function automatic real margin_register_db(logic [31:0] word);
    return 10.0 * $log10(real'(word[15:0]) / real'(MARGIN_ONE));
  endfunction
