`ifndef OZK_TB_ALIGN_TASKS_SVH
`define OZK_TB_ALIGN_TASKS_SVH

  // identification with the alignment left to the estimate

  localparam real FRAC_ONE = 65536.0;
  localparam real FRAC_LIMIT = 0.005;
  localparam real GAIN_LIMIT = 0.002;

  int estimate_delay;
  real estimate_frac;
  real estimate_c_re;
  real estimate_c_im;
  real estimate_step;
  bit estimate_known;

  // PA delay and gain seen by correlation with yd, from align_truth.txt
  real truth_tau;
  real truth_g_re;
  real truth_g_im;

  task automatic load_truth(input bit memory);
    string path;
    string name;
    int fd;
    int flag;
    real tau;
    real g_re;
    real g_im;
    bit found;
    path = {case_dir, "/align_truth.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    found = 1'b0;
    while ($fscanf(fd, "%s %d %f %f %f", name, flag, tau, g_re, g_im) == 5) begin
      if (name == signal_name && flag == int'(memory)) begin
        truth_tau = tau;
        truth_g_re = g_re;
        truth_g_im = g_im;
        found = 1'b1;
      end
    end
    $fclose(fd);
    if (!found) $fatal(1, "no truth for %s in %s", signal_name, path);
  endtask

  // ORx sees the PA input directly, so the loop delay is the ORx delay alone
  function automatic void make_pa_linear();
    foreach (u_plant.pa[c]) begin
      u_plant.pa[c].saturation = 1.0e6;
      u_plant.pa[c].pm_alpha = 0.0;
    end
    info("pa_linear", "1");
  endfunction

  function automatic real loop_delay(real pa_delay);
    return real'(2 * (ACT_LATENCY - 1) + u_plant.orx.delay) + u_plant.orx.frac + pa_delay;
  endfunction

  task automatic set_estimate(input int iterations, input int log2_l, input int log2_n,
                              input bit auto_step);
    reg_write(REG_ILC_CTRL, 32'(iterations) | (32'(auto_step) << 5) | (32'(log2_l) << 8) |
              (32'(log2_n) << 12));
    reg_write(REG_ILC_STEP, 32'(int'($floor(0.75 * STEP_ONE + 0.5))));
    reg_write(REG_ILC_INIT_GAIN, 32'(int'($floor(STEP_ONE / pa_small_gain + 0.5))));
    info("iterations", $sformatf("%0d", iterations));
    info("gain_law", "0");
    info("log2_l", $sformatf("%0d", log2_l));
    info("log2_n", $sformatf("%0d", log2_n));
    info("auto_step", $sformatf("%0d", auto_step));
  endtask

  task automatic set_window(input int first, input int lags);
    reg_write(REG_CAP_SEARCH_WINDOW, (32'(lags) << 16) | 32'(first));
    info("window", $sformatf("%0d %0d", first, lags));
  endtask

  // CH_ALIGN_DELAY, FRAC, GAIN and STEP are never written here
  task automatic estimate_bring_up(input int length, input int log2_l, input int iterations,
                                   input bit memory, input real snr_db, input int delay,
                                   input real frac, input real gain, input real phase_deg);
    chain = 0;
    open_files();
    configure_plant(memory, snr_db, delay, frac, gain, phase_deg);
    load_signal(length, memory);
    load_truth(memory);
    tracing = 1'b0;
    repeat (200) @(posedge clk);
    reg_write(REG_IRQ_ENABLE, 32'h3);
    // the Small-cell build maps CH_BRANCH_CFG of branch 0 only
`ifndef OZK_TB_SMALL
    write_datapath(chain);
`endif
    set_estimate(iterations, log2_l, $clog2(length), 1'b0);
    reg_write(REG_CAP_SETTLE, 32'd256);
    reg_write(REG_SOLVER_LOADING, SOLVER_LOADING);
    info("orx_delay", $sformatf("%0d", delay));
    info("orx_frac", $sformatf("%.9f", frac));
    info("orx_gain", $sformatf("%.9f %.9f", gain, phase_deg));
  endtask

  task automatic read_estimate(input string prefix);
    logic [31:0] word;
    reg_read(chain_reg(chain, CH_ALIGN_DELAY), word);
    estimate_delay = int'(word[9:0]);
    estimate_known = word[31];
    reg_read(chain_reg(chain, CH_ALIGN_FRAC), word);
    estimate_frac = real'(word[15:0]) / FRAC_ONE;
    reg_read(chain_reg(chain, CH_ALIGN_GAIN_I), word);
    estimate_c_re = real'(int'($signed(word[23:0]))) / GAIN_ONE;
    reg_read(chain_reg(chain, CH_ALIGN_GAIN_Q), word);
    estimate_c_im = real'(int'($signed(word[23:0]))) / GAIN_ONE;
    reg_read(chain_reg(chain, CH_ALIGN_STEP), word);
    estimate_step = real'(word[15:0]) / STEP_ONE;
    info({prefix, "estimate"}, $sformatf("%0d %0d %.9f %.12f %.12f %.9f", estimate_known,
                                         estimate_delay, estimate_frac, estimate_c_re,
                                         estimate_c_im, estimate_step));
    reg_read(chain_reg(chain, CH_LOOP_GAIN), word);
    info({prefix, "loop_gain"}, $sformatf("%0d %0d", word[15:0], word[31:16]));
  endtask

  // delay error in samples of the last read estimate
  function automatic real delay_error(real expected);
    return real'(estimate_delay) + estimate_frac - expected;
  endfunction

  // c = 1/g of the plant: ORx gain and phase times the PA's correlation gain
  function automatic real gain_error();
    real angle;
    real g_re;
    real g_im;
    real c_re;
    real c_im;
    real power;
    angle = u_plant.orx.phase_deg * PI / 180.0;
    g_re = u_plant.orx.gain * ($cos(angle) * truth_g_re - $sin(angle) * truth_g_im);
    g_im = u_plant.orx.gain * ($cos(angle) * truth_g_im + $sin(angle) * truth_g_re);
    power = g_re * g_re + g_im * g_im;
    c_re = g_re / power;
    c_im = -g_im / power;
    info("c_expected", $sformatf("%.12f %.12f", c_re, c_im));
    return $sqrt((estimate_c_re - c_re) * (estimate_c_re - c_re) +
                 (estimate_c_im - c_im) * (estimate_c_im - c_im)) / $sqrt(c_re * c_re + c_im * c_im);
  endfunction

  // one page write per 4,096 samples
  task automatic dump_window(input cap_mem_e mem, input int count, input string path);
    int fd;
    logic [31:0] word_i;
    logic [31:0] word_q;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int n = 0; n < count; n++) begin
      if (n % 4096 == 0) reg_write(REG_CAP_WINDOW_PAGE, {23'h0, 1'(n >> 12), 5'h0, 3'(mem)});
      reg_read(WIN_CAP_BASE + 16'((n % 4096) * 8), word_i);
      reg_read(WIN_CAP_BASE + 16'((n % 4096) * 8 + 4), word_q);
      $fwrite(fd, "%0d %0d %0d\n", n, int'($signed(word_i)), int'($signed(word_q)));
    end
    $fclose(fd);
  endtask

  task automatic window_energy(input cap_mem_e mem, input int count, output real energy);
    logic [31:0] word;
    real value;
    energy = 0.0;
    for (int n = 0; n < count; n++) begin
      if (n % 4096 == 0) reg_write(REG_CAP_WINDOW_PAGE, {23'h0, 1'(n >> 12), 5'h0, 3'(mem)});
      reg_read(WIN_CAP_BASE + 16'((n % 4096) * 8), word);
      value = real'(int'($signed(word)));
      energy += value * value;
      reg_read(WIN_CAP_BASE + 16'((n % 4096) * 8 + 4), word);
      value = real'(int'($signed(word)));
      energy += value * value;
    end
  endtask

  // IDENTIFY aborted once it shows the given phase
  task automatic identify_until(input phase_e phase, input longint unsigned limit,
                                output err_e result);
    clear_hooks();
    abort_phase = int'(phase);
    start_job(JOB_IDENTIFY, chain);
    wait_job(limit, 1'b1, result);
    read_log();
  endtask

  // IDENTIFY aborted at the first phase shown after the given one, however short
  task automatic identify_past(input phase_e phase, input longint unsigned limit,
                               output err_e result);
    longint unsigned deadline;
    bit sent;
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    deadline = cycle + limit;
    sent = 1'b0;
    while (!irq && !sent && cycle < deadline) begin
      poll_status();
      if (phase_now > int'(phase)) begin
        reg_write(REG_JOB_CMD, 32'(JOB_ABORT));
        if (phase_fd != 0) $fwrite(phase_fd, "abort %0d %0d\n", u_apb.last_done, phase_now);
        sent = 1'b1;
      end
    end
    abort_phase = sent ? -1 : int'(phase);
    wait_job(limit, 1'b1, result);
    read_log();
  endtask

  task automatic identify_to_update(input longint unsigned limit, output err_e result);
    identify_until(PHASE_UPDATE, limit, result);
  endtask

`endif
