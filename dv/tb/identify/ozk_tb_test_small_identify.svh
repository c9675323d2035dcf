  // Small-cell identification and tracking on a memoryless PA with the 10-bit ORx

  localparam int SMALL_LOG2_L = 3;
  localparam int SMALL_ITERATIONS = 6;
  localparam real SMALL_MU = 0.5;
  localparam logic [31:0] SMALL_MU_FP32 = 32'h3F00_0000;
  localparam int SLOPE_VALID_BIT = 22;

  // slope window
  function automatic logic [15:0] slope_addr(int c, int bank, int node);
    return WIN_SLOPE_BASE + 16'(c * 'h200 + bank * 'h100 + node * 4);
  endfunction

  task automatic read_slope_table(input int c, input int bank, input string path,
                                  output int values[LUT_NODES]);
    int fd;
    logic [31:0] word;
    fd = 0;
    if (path != "") begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open %s", path);
    end
    for (int node = 0; node < LUT_NODES; node++) begin
      reg_read(slope_addr(c, bank, node), word);
      values[node] = int'(word);
      if (fd != 0) $fwrite(fd, "%0d %0d\n", node, word);
    end
    if (fd != 0) $fclose(fd);
  endtask

  task automatic expect_slope_valid(input int c, input int bank, input bit valid,
                                    input string where);
    logic [31:0] status;
    reg_read(chain_reg(c, CH_STATUS), status);
    if (status[SLOPE_VALID_BIT+bank] != valid) begin
      fail($sformatf("%s: CH%0d_STATUS.SLOPE_VALID%0d is %0d", where, c, bank,
                     status[SLOPE_VALID_BIT+bank]));
    end
  endtask

  task automatic small_bring_up();
    logic [31:0] margin;
    logic [31:0] mu;
    chain = 0;
    open_files();
    configure_plant(1'b0, 40.0, 40, 0.3, 0.9, 30.0);
    load_signal(2048, 1'b0);
    tracing = 1'b1;
    repeat (200) @(posedge clk);
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_alignment(chain, 1.0 / j_max);
    set_ilc(SMALL_ITERATIONS, 1'b0, SMALL_LOG2_L, $clog2(samples), 0.75);
    reg_write(REG_CAP_SETTLE, 32'd256);
    reg_write(REG_TRACK_MU, SMALL_MU_FP32);
    reg_read(REG_TRACK_MU, mu);
    if (mu != SMALL_MU_FP32) fail($sformatf("TRACK_MU reads %h after a write of %h", mu, SMALL_MU_FP32));
    reg_read(REG_MARGIN, margin);
    info("mu", $sformatf("%.9f", SMALL_MU));
    info("amp_threshold", "1024");
    info("margin", $sformatf("%0d", margin[15:0]));
  endtask

  // ALIGN_FIXED clear, the delay searched over lags around the plant's delay
  task automatic small_estimate_alignment(input int iterations, input int log2_l, input int lags);
    reg_write(REG_ILC_CTRL, 32'(iterations) | (32'(log2_l) << 8) | (32'($clog2(samples)) << 12));
    reg_write(REG_CAP_SEARCH_WINDOW, (32'(lags) << 16) | 32'(align_delay - lags / 2));
  endtask

  // Bypass traffic, REF_CAPTURE, then IDENTIFY on that REF with its LUT read
  // in PHASE_VERIFY. With search_lags above 0 the IDENTIFY estimates the
  // alignment instead of using the one programmed from the plant.
  task automatic small_identify_sequence(input int search_lags = 0);
    err_e result;
    logic [31:0] status;
    small_bring_up();
    if (search_lags > 0) small_estimate_alignment(SMALL_ITERATIONS, SMALL_LOG2_L, search_lags);
    run_traffic(samples, "bypass");

    clear_hooks();
    start_job(JOB_REF_CAPTURE, chain);
    wait_job(40000, 1'b1, result);
    info("ref_result", $sformatf("%0d", result));
    if (result != ERR_NONE) fail($sformatf("REF_CAPTURE ended with code %0d", result));
    if (!last_irq_status[IRQ_JOB_DONE]) fail("REF_CAPTURE raised no JOB_DONE");

    clear_hooks();
    lut_pending = 1'b1;
    lut_path = "lut_identify.txt";
    start_job(JOB_IDENTIFY, chain, 1'b1);
    wait_job(400000, 1'b1, result);
    info("result", $sformatf("%0d", result));
    info("job_clocks", $sformatf("%0d", last_job_clocks));
    info("identify_fit_phases", fit_phases);
    if (result != ERR_NONE) fail($sformatf("IDENTIFY ended with code %0d", result));
    if (!last_irq_status[IRQ_JOB_DONE]) fail("IDENTIFY raised no JOB_DONE");
    if (lut_pending) fail("IDENTIFY never showed PHASE_VERIFY, LUT not read");
    else if (!lut_read_in_verify) fail("LUT read back did not finish inside PHASE_VERIFY");
    expect_idle_chain(SEL_BANK0, "identify");
    chain_status(status);
    if (bank_state_e'(status[5:4]) != BANK_COMMITTED) fail("bank 0 is not committed");
    read_nmse("identify_");
    read_log();

    dump_capture(CAP_MEM_REF, samples, "ref.txt");
    dump_capture(CAP_MEM_PLAY0, samples, "play0.txt");
    dump_capture(CAP_MEM_PLAY1, samples, "play1.txt");
    run_traffic(2 * samples, "traffic");
  endtask

  // Each TRACK reads its candidate in PHASE_VERIFY. Its x is not dumped
  // because the verification capture overwrites REF before a dump could end.
  // With refuse_last the last TRACK runs with MARGIN = 0xFFFF, which no
  // candidate can meet.
  task automatic small_track_sequence(input int tracks, input bit refuse_last);
    err_e result;
    logic [31:0] status;
    logic [31:0] margin;
    string prefix;

    // gain and phase drift, settled before the first TRACK
    u_plant.pa[chain].drift(-0.8, 6.0, 2000.0);
    info("drift", "-0.8 6.0 2000");
    run_traffic(6 * samples, "settle");
    run_traffic(2 * samples, "drifted");

    for (int n = 1; n <= tracks; n++) begin
      prefix = $sformatf("track%0d_", n);
      if (refuse_last && n == tracks) reg_write(REG_MARGIN, 32'hFFFF);
      reg_read(REG_MARGIN, margin);
      info({prefix, "margin"}, $sformatf("%0d", margin[15:0]));
      clear_hooks();
      lut_pending = 1'b1;
      lut_path = {prefix, "lut.txt"};
      start_job(JOB_TRACK, chain);
      wait_job(200000, 1'b1, result);
      info({prefix, "result"}, $sformatf("%0d", result));
      info({prefix, "start"}, $sformatf("%0d", job_start_cycle));
      info({prefix, "end"}, $sformatf("%0d", job_end_cycle));
      info({prefix, "fit_phases"}, fit_phases);
      if (result != ERR_NONE && result != ERR_NOT_BETTER) begin
        fail($sformatf("TRACK %0d ended with code %0d", n, result));
      end
      if (lut_pending) fail($sformatf("TRACK %0d never showed PHASE_VERIFY, LUT not read", n));
      else if (!lut_read_in_verify) fail($sformatf("TRACK %0d LUT read back ended after PHASE_VERIFY", n));
      chain_status(status);
      info({prefix, "status"}, $sformatf("%h", status));
      if (status[13:12] != TRIAL_IDLE) fail($sformatf("TRACK %0d: trial state %0d", n, status[13:12]));
      if (status[21]) fail($sformatf("TRACK %0d: a job still owns the chain", n));
      read_nmse(prefix);
      read_log();
      info({prefix, "not_better_logged"}, $sformatf("%0d", log_has(ERR_NOT_BETTER, PHASE_DECIDE)));
      dump_capture(CAP_MEM_PLAY0, samples, {prefix, "play0.txt"});
      run_traffic(2 * samples, {prefix, "traffic"});
    end
  endtask

  task automatic test_small_identify();
    small_identify_sequence();
    tracing = 1'b0;
    finish($sformatf("IDENTIFY in %0d clocks", last_job_clocks), 1'b1);
  endtask

  // Bypass traffic, then one IDENTIFY that a MARGIN of 0 commits into bank 0
  // whatever its fit, for the tests whose subject is a later job.
  task automatic small_commit_bank0(input int iterations, input int log2_l);
    err_e result;
    logic [31:0] status;
    small_bring_up();
    tracing = 1'b0;
    set_ilc(iterations, 1'b0, log2_l, $clog2(samples), 0.75);
    reg_write(REG_MARGIN, 32'h0);
    run_traffic(samples, "bypass");
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info("first_result", $sformatf("%0d %0d", result, last_job_clocks));
    if (result != ERR_NONE) fail($sformatf("first IDENTIFY ended with code %0d", result));
    if (!last_irq_status[IRQ_JOB_DONE]) fail("first IDENTIFY raised no JOB_DONE");
    expect_idle_chain(SEL_BANK0, "first");
    chain_status(status);
    if (bank_state_e'(status[5:4]) != BANK_COMMITTED) fail("bank 0 is not committed");
    expect_slope_valid(chain, 0, 1'b1, "first");
    read_log();
  endtask

  // live set in bank 0: state, slope table, kept peak and one traffic period
  logic [31:0] small_kept_status;
  logic [31:0] small_kept_peak;
  int small_kept_slopes[LUT_NODES];

  task automatic small_keep_live();
    chain_status(small_kept_status);
    read_slope_table(chain, 0, "", small_kept_slopes);
    reg_read(chain_reg(chain, CH_PEAK_BANK0), small_kept_peak);
    info("kept", $sformatf("%h %0d", small_kept_status, small_kept_peak));
    repeat (64) @(posedge clk);
    record_period(samples / 2);
  endtask

  // shadow_valid is the SLOPE_VALID1 flag the failed job must leave
  task automatic small_expect_live_kept(input string where, input bit shadow_valid);
    logic [31:0] status;
    logic [31:0] peak;
    int slopes[LUT_NODES];
    int changed;
    int mismatches;
    expect_bank0_kept(where);
    chain_status(status);
    if (status[9:8] != small_kept_status[9:8]) fail($sformatf("%s: bank 0 owner %0d, was %0d", where, status[9:8], small_kept_status[9:8]));
    if (bank_state_e'(status[7:6]) == BANK_COMMITTED) fail($sformatf("%s: bank 1 is committed", where));
    expect_slope_valid(chain, 0, 1'b1, where);
    expect_slope_valid(chain, 1, shadow_valid, where);
    read_slope_table(chain, 0, "", slopes);
    changed = 0;
    foreach (slopes[n]) if (slopes[n] != small_kept_slopes[n]) changed++;
    if (changed != 0) fail($sformatf("%s: %0d live slopes changed", where, changed));
    reg_read(chain_reg(chain, CH_PEAK_BANK0), peak);
    if (peak != small_kept_peak) fail($sformatf("%s: CH_PEAK_BANK0 reads %0d, was %0d", where, peak, small_kept_peak));
    repeat (64) @(posedge clk);
    compare_period(where, mismatches);
  endtask

  // largest I^2 + Q^2 of the chain's traffic file
  function automatic longint unsigned traffic_peak_power();
    longint value_i;
    longint value_q;
    longint unsigned power;
    longint unsigned peak;
    peak = 0;
    foreach (driver[chain].samples[p]) begin
      for (int lane = 0; lane < 2; lane++) begin
        value_i = longint'(driver[chain].samples[p][lane].i);
        value_q = longint'(driver[chain].samples[p][lane].q);
        power = value_i * value_i + value_q * value_q;
        if (power > peak) peak = power;
      end
    end
    return peak;
  endfunction
