  // Slip check of clean captures of a six-tone comb. The comb's lag 0 is only
  // about 6 % above its neighbours, so a repetition that has not slipped is
  // close to the decision.

  localparam int COMB_CHAIN = 1;
  localparam int COMB_ORX_DELAY = 19;
  localparam real COMB_POLY_RE[4] = '{-0.10, 0.015, 0.06, -0.015};
  localparam real COMB_POLY_IM[4] = '{0.04, -0.008, -0.02, 0.006};

  task automatic comb_bring_up();
    logic [31:0] coherence;
    chain = COMB_CHAIN;
    open_files();
    samples = 1024;
    configure_plant(1'b0, 300.0, COMB_ORX_DELAY, 0.0, 0.9, 30.0);
    foreach (u_plant.pa[c]) u_plant.pa[c].set_polynomial(COMB_POLY_RE, COMB_POLY_IM);
    driver[chain].source = SOURCE_FILE;
    driver[chain].valid_percent = 100;
    driver[chain].slot_pairs = 64;
    repeat (200) @(posedge clk);

    reg_write(REG_IRQ_ENABLE, 32'h3);
`ifndef OZK_TB_SMALL
    // Six tones can leave the GMP basis close to singular. The condition and
    // norm limits are set out of reach so that the job reaches its
    // verification.
    write_datapath(chain);
    reg_write(REG_SOLVER_COND_LIMIT, 32'h7149_F2CA);
    reg_write(REG_SOLVER_NORM_LIMIT, 32'h7149_F2CA);
`endif
    reg_write(chain_reg(chain, CH_PEAK_LIMIT), 32'hFFFF);
    write_alignment(chain, 1.0);
    if (align_delay != 73) fail($sformatf("loop delay %0d, expected 73", align_delay));

    // K = 1, L = 1, N = 1,024, alignment fixed
    reg_write(REG_ILC_CTRL, 32'd1 | (32'd1 << 6) | (32'd0 << 8) | (32'd10 << 12));

    // diagnosis only: a coherence above 1.0 keeps the slip check from deciding
    if ($value$plusargs("CAP_SLIP_COHERENCE=%h", coherence)) reg_write(REG_CAP_SLIP_COHERENCE, coherence);
  endtask

  // REF written over APB, the chain carrying the same signal
  task automatic comb_load(input string name);
    pair_t pair;
    signal_name = name;
    driver[chain].load({case_dir, "/", name, ".hex"});
    if (driver[chain].samples.size() != samples / 2) $fatal(1, "%s holds %0d pairs", name, driver[chain].samples.size());
    reg_write(REG_CAP_WINDOW_PAGE, 32'(CAP_MEM_REF));
    for (int n = 0; n < samples; n++) begin
      pair = driver[chain].samples[n/2];
      reg_write(WIN_CAP_BASE + 16'(n * 8), 32'(signed'(pair[n%2].i)));
      reg_write(WIN_CAP_BASE + 16'(n * 8 + 4), 32'(signed'(pair[n%2].q)));
    end
  endtask

  function automatic string comb_rejects(logic [31:0] word);
    return $sformatf("overrange %0d, gap %0d, blanking %0d, slip %0d", word[7:0], word[15:8], word[23:16],
                     word[31:24]);
  endfunction

  task automatic comb_dump(input cap_mem_e mem, input string path);
    int value_i[];
    int value_q[];
    int fd;
    read_memory(mem, samples, value_i, value_q);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    foreach (value_i[n]) $fwrite(fd, "%0d %0d %0d\n", n, value_i[n], value_q[n]);
    $fclose(fd);
  endtask

  // IDENTIFY with USE_REF aborted in its update pass, so that OBS keeps the
  // capture for the scoring script
  task automatic comb_capture(input string name, input string prefix, inout string figures);
    err_e result;
    logic [31:0] rejects;
    comb_load(name);
    clear_hooks();
    rejects_watch = 1'b1;
    rejects_phase = PHASE_CAPTURE;
    abort_phase = PHASE_UPDATE;
    start_job(JOB_IDENTIFY, chain, 1'b1);
    wait_job(100000, 1'b1, result);
    reg_read(REG_CAP_REJECTS, rejects);
    info({prefix, "capture"}, $sformatf("%0d %h %h", result, rejects, rejects_seen));
    if (abort_phase >= 0) begin
      fail($sformatf("%s: IDENTIFY ended with code %0d before its update pass, CAP_REJECTS 0x%08h (%s)", name,
                     result, rejects, comb_rejects(rejects)));
      read_log();
      return;
    end
    expect_job_error(result, ERR_ABORTED, PHASE_UPDATE, name);
    if (rejects_seen != '0) fail($sformatf("%s: the capture rejected %s", name, comb_rejects(rejects_seen)));
    comb_dump(CAP_MEM_REF, {prefix, "ref.txt"});
    comb_dump(CAP_MEM_OBS0, {prefix, "obs0.txt"});
    comb_dump(CAP_MEM_OBS1, {prefix, "obs1.txt"});
    info("comb_signal", $sformatf("%s %s/%s.hex %0d", prefix, case_dir, name, align_delay));
    figures = {figures, $sformatf("%s%s: capture kept", figures == "" ? "" : ", ", name)};
  endtask

  // A whole IDENTIFY on the comb. Every capture of it must be kept, and the
  // job must reach the decision.
  task automatic comb_identify(input string name, inout string figures);
    err_e result;
    logic [31:0] status;
    comb_load(name);
    clear_hooks();
    rejects_watch = 1'b1;
    rejects_phase = PHASE_CAPTURE;
    start_job(JOB_IDENTIFY, chain, 1'b1);
    wait_job(200000, 1'b1, result);
    info("identify_result", $sformatf("%0d %h %0d", result, rejects_seen, last_job_clocks));
    if (rejects_seen != '0) fail($sformatf("%s: IDENTIFY rejected %s", name, comb_rejects(rejects_seen)));
    if (!phase_seen[PHASE_UPDATE] || !phase_seen[PHASE_BASELINE] || !phase_seen[PHASE_VERIFY]) begin
      fail($sformatf("%s: IDENTIFY ended with code %0d, update %0d, baseline %0d, verify %0d seen", name, result,
                     phase_seen[PHASE_UPDATE], phase_seen[PHASE_BASELINE], phase_seen[PHASE_VERIFY]));
    end
    if (result == ERR_NONE) begin
      if (!last_irq_status[IRQ_JOB_DONE]) fail($sformatf("%s: IDENTIFY raised no JOB_DONE", name));
      chain_status(status);
      if (bank_state_e'(status[5:4]) != BANK_COMMITTED) fail($sformatf("%s: bank 0 is not committed", name));
      expect_idle_chain(SEL_BANK0, "identify");
    end else if (result == ERR_NOT_BETTER) begin
      expect_job_error(result, ERR_NOT_BETTER, PHASE_DECIDE, name);
      expect_idle_chain(SEL_BYPASS, "identify");
    end else begin
      fail($sformatf("%s: IDENTIFY ended with code %0d, expected a commit or ERR_NOT_BETTER", name, result));
    end
    figures = {figures, $sformatf("%s%s: IDENTIFY code %0d in %0d clocks", figures == "" ? "" : ", ", name, result,
                                  last_job_clocks)};
  endtask

  // Each signal is captured once and scored afterwards, and the first then
  // runs a whole IDENTIFY. The names are those of slip_comb_cases.py.
  task automatic test_slip_comb();
    string figures;
    comb_bring_up();
    figures = "";
    comb_capture("slip_comb_a_1024", "a_", figures);
    comb_capture("slip_comb_b_1024", "b_", figures);
    comb_capture("slip_comb_c_1024", "c_", figures);
    comb_identify("slip_comb_a_1024", figures);
    finish(figures, 1'b1);
  endtask
