  localparam int PHASE_RESET_CLOCKS = 4;
  localparam int PHASE_WAIT_LIMIT = 200000;
  localparam int PHASE_ATTEMPTS = 3;

  // registers lost in a reset, written again as bring_up wrote them
  task automatic program_identify(input int log2_l, input int iterations);
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_datapath(chain);
    write_alignment(chain, 1.0 / j_max);
    set_ilc(iterations, 1'b0, log2_l, $clog2(samples), 0.75);
    reg_write(REG_CAP_SETTLE, 32'd256);
    reg_write(REG_SOLVER_LOADING, SOLVER_LOADING);
    relax_norm_limit();
  endtask

  // polls JOB_STATUS until the job shows the phase, then resets the block
  task automatic reset_in_phase(input job_e job, input int phase, output bit hit,
                                output int compared);
    longint unsigned deadline;
    longint unsigned released;
    logic [31:0] data;
    hit = 1'b0;
    compared = 0;
    clear_hooks();
    start_job(job, chain);
    deadline = cycle + PHASE_WAIT_LIMIT;
    while (cycle < deadline && !irq) begin
      poll_status();
      if (phase_now == phase) begin
        hit = 1'b1;
        break;
      end
    end
    if (!hit) begin
      wait_sequencer_idle();
      return;
    end

    // reset, then an APB read and a CFR pair in the first clock out
    start_logs();

    // join_none, so that the release is counted from the edge reset_dut returns on
    fork
      for (int n = 0; n < PHASE_RESET_CLOCKS; n++) begin
        @(negedge clk);
        if (dac_pair != '0) fail($sformatf("phase %0d: o_dac_pair not zero in reset clock %0d", phase, n));
      end
    join_none
    reset_dut(PHASE_RESET_CLOCKS);
    released = cycle + 1;
    u_apb.read(REG_ID, data);
    if (data != ID_VALUE) fail($sformatf("phase %0d: ID reads 0x%08h in the first access", phase, data));
    if (u_apb.last_done != released + 2) begin
      fail($sformatf("phase %0d: first read done in cycle %0d, reset released in %0d", phase,
                     u_apb.last_done, released));
    end
    repeat (2 * ACT_LATENCY_LIMIT) @(posedge clk);
    stop_logs();
    check_after_reset(chain, released, compared);
    if (compared == 0) fail($sformatf("phase %0d: no traffic pair compared after reset", phase));
    if (phase_fd != 0) $fwrite(phase_fd, "reset %0d %0d %0d\n", released, job, phase);
  endtask

  // the state the interface specification gives for the end of a reset
  task automatic expect_reset_state(input string where);
    logic [31:0] word;
    for (int c = 0; c < CHAINS; c++) begin
      reg_read(chain_reg(c, CH_STATUS), word);
      if (sel_e'(word[1:0]) != SEL_BYPASS) fail($sformatf("%s: chain %0d LIVE %0d", where, c, word[1:0]));
      if (word[5:4] != BANK_EMPTY || word[7:6] != BANK_EMPTY) begin
        fail($sformatf("%s: chain %0d bank states %0d %0d", where, c, word[5:4], word[7:6]));
      end
      if (word[13:12] != TRIAL_IDLE || word[21]) fail($sformatf("%s: chain %0d status %h", where, c, word));
      reg_read(chain_reg(c, CH_ALIGN_DELAY), word);
      if (word[31]) fail($sformatf("%s: chain %0d alignment still known", where, c));
    end
    reg_read(REG_JOB_STATUS, word);
    if (word[0] || phase_e'(word[15:12]) != PHASE_IDLE) fail($sformatf("%s: JOB_STATUS %h", where, word));
    reg_read(REG_LOG_STATUS, word);
    if (word[4:0] != 0) fail($sformatf("%s: %0d log entries", where, word[4:0]));
    reg_read(REG_IRQ_STATUS, word);
    if (word != 0 || irq) fail($sformatf("%s: IRQ_STATUS %h, o_irq %b", where, word, irq));
  endtask

  // REF is empty when an IDENTIFY with USE_REF is refused
  task automatic expect_ref_empty(input string where);
    err_e result;
    clear_hooks();
    start_job(JOB_IDENTIFY, chain, 1'b1);
    wait_job(2000, 1'b0, result);
    if (result != ERR_NO_REF) fail($sformatf("%s: IDENTIFY with USE_REF ended with code %0d", where, result));
    read_log();
  endtask

  task automatic identify_to_commit(input string where);
    err_e result;
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(PHASE_WAIT_LIMIT, 1'b1, result);
    if (result != ERR_NONE) fail($sformatf("%s: IDENTIFY ended with code %0d", where, result));
  endtask

  task automatic test_reset_phases();
    err_e result;
    bit identify_seen[16];
    bit track_seen[16];
    bit hit;
    int compared;
    int total_compared;
    int resets;
    string identify_list;
    string track_list;

    bring_up(2048, 0, 2, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    tracing = 1'b0;

    // phases of one IDENTIFY and one TRACK run through
    identify_to_commit("reference");
    identify_seen = phase_seen;
    clear_hooks();
    start_job(JOB_TRACK, chain);
    wait_job(PHASE_WAIT_LIMIT, 1'b1, result);
    if (result != ERR_NONE && result != ERR_NOT_BETTER) fail($sformatf("reference TRACK ended with code %0d", result));
    track_seen = phase_seen;

    resets = 0;
    total_compared = 0;
    identify_list = "";
    for (int phase = PHASE_REF; phase <= PHASE_RESTORE; phase++) begin
      if (!identify_seen[phase]) continue;

      // a short phase can fall between two status reads
      hit = 1'b0;
      for (int attempt = 0; attempt < PHASE_ATTEMPTS && !hit; attempt++) begin
        reset_in_phase(JOB_IDENTIFY, phase, hit, compared);
      end
      if (!hit) begin
        fail($sformatf("IDENTIFY never showed phase %0d in %0d runs", phase, PHASE_ATTEMPTS));
        continue;
      end
      resets++;
      total_compared += compared;
      identify_list = {identify_list, $sformatf(" %0d", phase)};
      expect_reset_state($sformatf("IDENTIFY phase %0d", phase));
      program_identify(0, 2);
      expect_ref_empty($sformatf("IDENTIFY phase %0d", phase));
    end

    track_list = "";
    for (int phase = PHASE_REF; phase <= PHASE_RESTORE; phase++) begin
      if (!track_seen[phase]) continue;
      hit = 1'b0;
      for (int attempt = 0; attempt < PHASE_ATTEMPTS && !hit; attempt++) begin
        if (attempt == 0) identify_to_commit($sformatf("before TRACK phase %0d", phase));
        reset_in_phase(JOB_TRACK, phase, hit, compared);
      end
      if (!hit) begin
        fail($sformatf("TRACK never showed phase %0d in %0d runs", phase, PHASE_ATTEMPTS));
        continue;
      end
      resets++;
      total_compared += compared;
      track_list = {track_list, $sformatf(" %0d", phase)};
      expect_reset_state($sformatf("TRACK phase %0d", phase));
      program_identify(0, 2);
      expect_ref_empty($sformatf("TRACK phase %0d", phase));
    end

    // a whole identification after the last reset
    identify_to_commit("after the last reset");
    expect_idle_chain(SEL_BANK0, "final");

    finish($sformatf({"%0d resets, IDENTIFY phases%s, TRACK phases%s; %0d pairs exact after reset; ",
                      "reset cycles with o_dac_valid or PREADY high: %0d in the first cycle, %0d later; ",
                      "IDENTIFY after the last reset committed"},
                     resets, identify_list, track_list, total_compared, reset_first_cycle_errors,
                     reset_errors), 1'b0);
  endtask
