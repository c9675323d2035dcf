  // score_modes.py rebuilds the actuator input of every clock from the trace,
  // so tracing stays on from the bring-up to the last traffic pair.
  localparam int MODES_SETTLE_LIMIT = 20000;
  localparam int MODES_JOB_LIMIT = 200000;

  int modes_jobs;
  int slots_fd;

  typedef struct {
    int phase;
    int value;
  } limit_step_t;

  // fixed set, a mild expansion with phase on branch 0 and small terms elsewhere
  function automatic logic [31:0] modes_node(int k, int node);
    real r2;
    real gain_re;
    real gain_im;
    r2 = (real'(node) / 64.0) * (real'(node) / 64.0);
    if (k == 0) begin
      gain_re = (1.0 + 0.25 * r2) * $cos(0.15 * r2);
      gain_im = (1.0 + 0.25 * r2) * $sin(0.15 * r2);
    end else begin
      gain_re = 0.01 * real'((7 * k) % 5 - 2) * (1.0 + r2);
      gain_im = 0.01 * real'((3 * k) % 5 - 2);
    end
    return {16'(int'($floor(gain_re * 8192.0 + 0.5))), 16'(int'($floor(gain_im * 8192.0 + 0.5)))};
  endfunction

  task automatic load_modes_set(input bit record);
    int fd;
    logic [31:0] word;
    int errors_before;
    fd = 0;
    if (record) begin
      fd = $fopen("lut_written.txt", "w");
      if (fd == 0) $fatal(1, "cannot open lut_written.txt");
    end
    errors_before = u_apb.errors;
    for (int k = 0; k < BRANCHES; k++) begin
      for (int node = 0; node < LUT_NODES; node++) begin
        word = modes_node(k, node);
        reg_write(WIN_LUT_BASE + 16'(chain * 'h1000 + k * 'h100 + node * 4), word);
        if (fd != 0) $fwrite(fd, "%0d %0d %0d %0d\n", k, node, $signed(word[31:16]), $signed(word[15:0]));
      end
    end
    if (fd != 0) $fclose(fd);
    if (u_apb.errors != errors_before) fail("LUT window writes into the shadow bank were refused");
  endtask

  task automatic modes_limit(input int value);
    reg_write(chain_reg(chain, CH_PEAK_LIMIT), 32'(value));
    info("limit", $sformatf("%0d %0d", u_apb.last_done, value));
  endtask

  function automatic void modes_event(string name);
    info("event", $sformatf("%s %0d", name, cycle));
  endfunction

  // valid slot strobes of the chain, as present in each cycle
  task automatic log_slots();
    forever begin
      @(negedge clk);
      if (slots_fd != 0 && tx_valid[chain] && tx_slot[chain]) $fwrite(slots_fd, "%0d\n", cycle);
    end
  endtask

  task automatic expect_banks(input bank_state_e bank0, input bank_state_e bank1, input string where);
    logic [31:0] status;
    chain_status(status);
    info({where, "_status"}, $sformatf("%h", status));
    if (bank_state_e'(status[5:4]) != bank0 || bank_state_e'(status[7:6]) != bank1) begin
      fail($sformatf("%s: bank states %0d and %0d, expected %0d and %0d", where, status[5:4], status[7:6],
                     bank0, bank1));
    end
  endtask

  task automatic expect_owner(input int bank, input owner_e owner, input string where);
    logic [31:0] status;
    chain_status(status);
    if (owner_e'(status[8+2*bank+:2]) != owner) begin
      fail($sformatf("%s: bank %0d owner %0d, expected %0d", where, bank, status[8+2*bank+:2], owner));
    end
  endtask

  // An enable with no committed bank answers PSLVERR, logs ERR_NO_COMMITTED
  // in PHASE_IDLE and arms nothing.
  task automatic refuse_enable(input string where);
    logic [31:0] status;
    logic [31:0] control;
    int count;
    read_log();
    reg_write(chain_reg(chain, CH_CTRL), 32'h1, 1'b1);
    modes_event({"refused_", where});
    read_log();
    count = 0;
    foreach (log_entries[n]) count++;
    if (count != 1 || !log_has(ERR_NO_COMMITTED, PHASE_IDLE)) begin
      fail($sformatf("%s: refused enable left %0d log entries, expected one ERR_NO_COMMITTED in PHASE_IDLE",
                     where, count));
    end
    reg_read(chain_reg(chain, CH_CTRL), control);
    chain_status(status);
    info({where, "_refused_status"}, $sformatf("%h %h", control, status));
    if (control[0]) fail($sformatf("%s: CH_CTRL.DPD_EN reads 1 after a refused enable", where));
    if (sel_e'(status[1:0]) != SEL_BYPASS || sel_e'(status[3:2]) != SEL_BYPASS) begin
      fail($sformatf("%s: selection %0d/%0d after a refused enable", where, status[1:0], status[3:2]));
    end
    if (status[15] || status[19]) fail($sformatf("%s: a change is armed or held after a refused enable", where));
    repeat (2 * ACT_LATENCY) @(posedge clk);
    chain_status(status);
    if (sel_e'(status[3:2]) != SEL_BYPASS) fail($sformatf("%s: actuator left bypass", where));
  endtask

  // waits until the chain settles on the given selection
  task automatic settle_on(input sel_e live, input string where);
    settle_chain(live, MODES_SETTLE_LIMIT, where);
    modes_event({"settled_", where});
  endtask

  // A job with limit writes at the phases listed. REF samples 0 and 1 are
  // read once the job is past its own REF capture.
  task automatic modes_job(input job_e job, input limit_step_t steps[$], output err_e result);
    longint unsigned deadline;
    clear_hooks();
    ref0_pending = 1;
    start_job(job, chain);
    modes_jobs++;
    deadline = cycle + MODES_JOB_LIMIT;
    while (!irq && cycle < deadline) begin
      poll_status();
      run_hooks();
      if (steps.size() != 0 && phase_now == steps[0].phase) begin
        modes_limit(steps[0].value);
        void'(steps.pop_front());
      end
    end
    wait_job(MODES_JOB_LIMIT, 1'b0, result);
    if (steps.size() != 0) fail($sformatf("job %0d: phase %0d never seen", job, steps[0].phase));
    info("job", $sformatf("%0d %0d %0d %0d %0d", modes_jobs, job, job_start_cycle, job_end_cycle, result));
    if (ref0_valid) info("ref0", $sformatf("%0d %h", modes_jobs, ref0_pair));
    else fail($sformatf("job %0d: REF sample 0 not read", job));
    ref0_valid = 1'b0;
    read_log();
  endtask

  task automatic test_modes();
    err_e result;
    logic [31:0] status;
    logic [31:0] control;
    logic [31:0] word;
    limit_step_t steps[$];

    bring_up(2048, 0, 1, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    modes_jobs = 0;
    slots_fd = $fopen("slots.txt", "w");
    if (slots_fd == 0) $fatal(1, "cannot open slots.txt");
    fork
      log_slots();
    join_none
    modes_limit(32767);
    repeat (256) @(posedge clk);

    // no committed bank after reset, after an APB load and after a discard
    expect_banks(BANK_EMPTY, BANK_EMPTY, "reset");
    refuse_enable("reset");
    load_modes_set(1'b1);
    expect_banks(BANK_LOADED, BANK_EMPTY, "loaded");
    expect_owner(0, OWNER_APB, "loaded");
    refuse_enable("loaded");
    reg_write(chain_reg(chain, CH_CTRL), 32'h2);
    expect_banks(BANK_EMPTY, BANK_EMPTY, "discard");
    expect_owner(0, OWNER_NONE, "discard");
    refuse_enable("discard");

    // loaded set rolled back to bypass, limit lowered in its trial
    load_modes_set(1'b0);
    reg_write(REG_MARGIN, 32'hFFFF);
    steps = '{'{phase: PHASE_VERIFY, value: 7000}};
    modes_job(JOB_VERIFY, steps, result);
    modes_limit(32767);
    if (result != ERR_NOT_BETTER) fail($sformatf("VERIFY against 0xFFFF ended with code %0d", result));
    if (!log_has(ERR_NOT_BETTER, PHASE_DECIDE)) fail("rollback logged no ERR_NOT_BETTER in PHASE_DECIDE");
    expect_idle_chain(SEL_BYPASS, "rollback");
    expect_banks(BANK_LOADED, BANK_EMPTY, "rollback");
    refuse_enable("rollback");

    // same set committed with a margin of zero
    load_modes_set(1'b0);
    reg_write(REG_MARGIN, 32'h0);
    steps = '{};
    modes_job(JOB_VERIFY, steps, result);
    if (result != ERR_NONE) fail($sformatf("VERIFY with a margin of 0 ended with code %0d", result));
    expect_idle_chain(SEL_BANK0, "commit");
    expect_banks(BANK_COMMITTED, BANK_EMPTY, "commit");
    reg_read(chain_reg(chain, CH_CTRL), control);
    if (!control[0]) fail("CH_CTRL.DPD_EN reads 0 with the committed set live");

    // limit moved and DPD switched off and on in traffic
    repeat (500) @(posedge clk);
    modes_limit(6000);
    repeat (300) @(posedge clk);
    modes_limit(32767);
    repeat (300) @(posedge clk);
    reg_write(chain_reg(chain, CH_CTRL), 32'h0);
    modes_event("disable");
    settle_on(SEL_BYPASS, "disable");
    repeat (200) @(posedge clk);
    reg_write(chain_reg(chain, CH_CTRL), 32'h1);
    modes_event("enable");
    settle_on(SEL_BANK0, "enable");
    repeat (300) @(posedge clk);

    // IDENTIFY from the live bank, limit lowered while u1 plays in bypass.
    // A fitted set can beat the fixed one by more than the largest margin,
    // so the candidate is verified at a limit far below the signal to make
    // it lose.
    reg_write(REG_MARGIN, 32'hFFFF);
    steps = '{
        '{phase: PHASE_CAPTURE, value: 13000},
        '{phase: PHASE_UPDATE, value: 32767},
        '{phase: PHASE_TRIAL, value: 4000}
    };
    modes_job(JOB_IDENTIFY, steps, result);
    modes_limit(32767);
    if (result != ERR_NOT_BETTER) fail($sformatf("IDENTIFY against 0xFFFF ended with code %0d", result));
    expect_idle_chain(SEL_BANK0, "identify");
    expect_banks(BANK_COMMITTED, BANK_LOADED, "identify");
    dump_theta(chain, 1, "theta1.txt");
    dump_lut(chain, "lut1.txt");
    repeat (300) @(posedge clk);

    // a configuration write in bypass empties both banks
    reg_write(chain_reg(chain, CH_CTRL), 32'h0);
    modes_event("disable2");
    settle_on(SEL_BYPASS, "disable2");
    repeat (100) @(posedge clk);
    reg_write(chain_reg(chain, CH_BRANCH_CFG), {20'h0, 4'(branch_lag(0)), 4'h0, 4'(branch_delay(0))});
    modes_event("config");
    expect_banks(BANK_EMPTY, BANK_EMPTY, "config");
    expect_owner(0, OWNER_NONE, "config");
    expect_owner(1, OWNER_NONE, "config");
    chain_status(status);
    if (status[18:17] != 2'b00) fail("theta-valid flags set after a configuration write");
    refuse_enable("config");
    repeat (600) @(posedge clk);
    modes_event("end");

    reg_read(chain_reg(chain, CH_GUARD_COUNT), word);
    info("guard_count", $sformatf("%0d", word));
    tracing = 1'b0;
    $fclose(slots_fd);
    slots_fd = 0;
    dump_window(CAP_MEM_PLAY0, samples, "play0.txt");
    dump_window(CAP_MEM_PLAY1, samples, "play1.txt");
    finish($sformatf("%0d jobs, guard count %0d", modes_jobs, word), 1'b1);
  endtask
