  // ABORT in every phase of every job, and the job results the identification
  // tests leave out, on the Small-cell build

  localparam int SMALL_ABORT_LAGS = 16;
  localparam int SMALL_STROBE_TIMEOUT = 20000;
  localparam int SMALL_REJECT_LIMIT = 3;
  localparam real SMALL_DIVERGE_PA_GAIN = 1.6;
  localparam int LUT_PHASE_ATTEMPTS = 4;

  longint unsigned small_irq_edge;

  task automatic small_watch_irq();
    forever begin
      @(posedge clk);
      if (irq && small_irq_edge == 0) small_irq_edge = cycle + 1;
    end
  endtask

  // T <= 256 + W of the interface abort rule
  function automatic longint small_abort_bound(job_e job, int phase);
    longint wait_clocks;
    case (phase)
      PHASE_INIT, PHASE_UPDATE, PHASE_VERIFY: wait_clocks = samples / 2;
      PHASE_ALIGN: wait_clocks = 5000 * ((SMALL_ABORT_LAGS + 2 + 15) / 16) + 2 * samples + 4000;
      PHASE_FIT, PHASE_SOLVE, PHASE_LUT: wait_clocks = 35000;
      PHASE_BASELINE: wait_clocks = job == JOB_VERIFY ? samples / 2 : 35000;
      PHASE_RESTORE: wait_clocks = job == JOB_IDENTIFY || job == JOB_VERIFY ? samples / 2 : 0;
      default: wait_clocks = 0;
    endcase
    return 256 + wait_clocks;
  endfunction

  // bank 0 stays live and committed, the chain idle
  task automatic expect_bank0_kept(input string where);
    logic [31:0] status;
    expect_idle_chain(SEL_BANK0, where);
    chain_status(status);
    if (bank_state_e'(status[5:4]) != BANK_COMMITTED) fail($sformatf("%s: bank 0 no longer committed", where));
    if (status[15]) fail($sformatf("%s: a change is still armed", where));
  endtask

  // the identified set, LUT and slope table, loaded over APB into the shadow bank
  task automatic small_load_set();
    logic [31:0] status;
    logic [31:0] lut[LUT_NODES];
    int slopes[LUT_NODES];
    int shadow;
    int refused_writes;
    chain_status(status);
    shadow = int'(status[14]);
    read_lut_file("lut_identify.txt", lut);
    read_slope_table(chain, 0, "", slopes);
    refused_writes = u_apb.errors;
    for (int node = 0; node < LUT_NODES; node++) begin
      reg_write(WIN_LUT_BASE + 16'(chain * 'h1000 + node * 4), lut[node]);
      reg_write(slope_addr(chain, shadow, node), 32'(slopes[node]));
    end
    if (u_apb.errors != refused_writes) fail("shadow writes of the load were refused");
    chain_status(status);
    if (owner_e'(status[8+2*shadow+:2]) != OWNER_APB) fail("shadow bank not owned by APB after the load");
  endtask

  // empties the shadow bank, keeping DPD on bank 0
  task automatic small_discard();
    reg_write(chain_reg(chain, CH_CTRL), 32'h3);
  endtask

  task automatic small_abort_job(input job_e job, input int phase, output bit phase_found,
                                 inout string figures);
    err_e result;
    int count;
    int logged_phase;
    longint clocks;
    longint bound;
    string where;
    where = $sformatf("job %0d, ABORT in phase %0d", job, phase);
    if (job == JOB_VERIFY) small_load_set();
    read_log();
    clear_hooks();
    abort_phase = phase;
    small_irq_edge = 0;
    start_job(job, chain);
    wait_job(300000, 1'b1, result);
    if (job == JOB_VERIFY) small_discard();
    phase_found = abort_phase < 0;
    if (!phase_found) begin
      info("abort_missed", $sformatf("%0d %0d %0d", job, phase, result));
      read_log();
      return;
    end
    read_log();
    count = 0;
    logged_phase = phase;
    foreach (log_entries[n]) begin
      if (log_entries[n].code == ERR_ABORTED) begin
        count++;
        logged_phase = log_entries[n].phase;
      end
    end
    clocks = longint'(small_irq_edge) - longint'(abort_cycle);
    bound = small_abort_bound(job, logged_phase);
    info("abort", $sformatf("%0d %0d %0d %0d %0d %0d", job, phase, logged_phase, result, clocks, bound));
    figures = {figures, $sformatf(" %0d/%0d:%0d", job, logged_phase, clocks)};

    // in RESTORE the job may end with its own result
    if (phase == PHASE_RESTORE && (result == ERR_NONE || result == ERR_NOT_BETTER) && count == 0) begin
      if (result == ERR_NONE && (job == JOB_IDENTIFY || job == JOB_TRACK || job == JOB_VERIFY)) begin
        fail($sformatf("%s: the job committed against a margin of 0xFFFF", where));
      end
    end else begin
      if (result != ERR_ABORTED) fail($sformatf("%s: job ended with code %0d", where, result));
      if (!last_irq_status[IRQ_JOB_ERROR]) fail($sformatf("%s: no JOB_ERROR interrupt", where));
      if (count != 1) fail($sformatf("%s: %0d ERR_ABORTED log entries", where, count));
    end
    if (small_irq_edge == 0) fail($sformatf("%s: interrupt never seen", where));
    else if (clocks > bound) fail($sformatf("%s: %0d clocks from the ABORT to the interrupt, bound %0d", where, clocks, bound));
    expect_bank0_kept(where);
  endtask

  // A complete run records the phases, then each one is aborted. PHASE_LUT
  // lasts under three clocks, so the status poll can miss it and it is
  // retried. Each retry starts one clock later, because a retry from the
  // same state repeats the same poll alignment.
  task automatic small_abort_every_phase(input job_e job, inout string figures);
    err_e result;
    bit seen[16];
    bit found;
    string listed;
    if (job == JOB_VERIFY) small_load_set();
    read_log();
    clear_hooks();
    start_job(job, chain);
    wait_job(300000, 1'b1, result);
    if (job == JOB_VERIFY) small_discard();
    read_nmse($sformatf("complete_%0d_", job));
    read_log();
    seen = phase_seen;
    listed = "";
    foreach (seen[p]) if (seen[p]) listed = {listed, $sformatf(" %0d", p)};
    info("phases", $sformatf("%0d %0d%s", job, result, listed));
    if (job == JOB_REF_CAPTURE || job == JOB_MONITOR) begin
      if (result != ERR_NONE) fail($sformatf("job %0d ended with code %0d", job, result));
    end else if (result != ERR_NOT_BETTER) begin
      fail($sformatf("job %0d ended with code %0d against a margin of 0xFFFF", job, result));
    end
    expect_bank0_kept($sformatf("complete_%0d", job));
    for (int phase = PHASE_REF; phase <= PHASE_RESTORE; phase++) begin
      if (!seen[phase]) continue;
      found = 1'b0;
      for (int attempt = 0; attempt < (phase == PHASE_LUT ? LUT_PHASE_ATTEMPTS : 1) && !found; attempt++) begin
        repeat (attempt) @(posedge clk);
        small_abort_job(job, phase, found, figures);
      end
      if (!found) fail($sformatf("job %0d: phase %0d never seen again, no ABORT written", job, phase));
    end
  endtask

  task automatic test_small_abort_phases();
    string figures;

    // The live set is identified with the alignment estimate as well. Scored
    // under the estimate, a set identified on the programmed alignment reads
    // about 15 dB worse than the candidate, which then commits even against
    // a MARGIN of 0xFFFF.
    small_identify_sequence(SMALL_ABORT_LAGS);
    tracing = 1'b0;
    reg_write(REG_STROBE_TIMEOUT, 32'(SMALL_STROBE_TIMEOUT));

    // IDENTIFY estimates the alignment, so PHASE_ALIGN is among its phases
    small_estimate_alignment(2, 0, SMALL_ABORT_LAGS);

    // live set and candidate both at the noise floor, so every job leaves bank 0 live
    reg_write(REG_MARGIN, 32'hFFFF);
    fork
      small_watch_irq();
    join_none
    figures = "job/phase:clocks";
    small_abort_every_phase(JOB_IDENTIFY, figures);
    small_abort_every_phase(JOB_TRACK, figures);
    small_abort_every_phase(JOB_REF_CAPTURE, figures);
    small_abort_every_phase(JOB_MONITOR, figures);
    small_abort_every_phase(JOB_VERIFY, figures);
    finish(figures, 1'b0);
  endtask

  // a phase of -1 accepts the entry in any phase
  task automatic expect_small_error(input err_e result, input err_e code, input int phase,
                                    input string where);
    int count;
    if (result != code) fail($sformatf("%s: job ended with code %0d, expected %0d", where, result, code));
    if (!last_irq_status[IRQ_JOB_ERROR]) fail($sformatf("%s: no JOB_ERROR interrupt", where));
    read_log();
    count = 0;
    foreach (log_entries[n]) if (log_entries[n].code == code) count++;
    if (count != 1) fail($sformatf("%s: %0d log entries with code %0d, expected one", where, count, code));
    if (!log_has(code, phase)) fail($sformatf("%s: no log entry with code %0d in phase %0d", where, code, phase));
  endtask

  // one IDENTIFY that the margin of 0xFFFF must roll back
  task automatic small_identify_rolled_back(input string where, input int log2_l, input int log2_n,
                                            input bit gain_law);
    err_e result;
    set_ilc(1, gain_law, log2_l, log2_n, 0.75);
    read_log();
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(400000, 1'b1, result);
    info({where, "_result"}, $sformatf("%0d", result));
    expect_small_error(result, ERR_NOT_BETTER, PHASE_DECIDE, where);
    expect_bank0_kept(where);
  endtask

  task automatic test_small_corners();
    detection_t steps[$];
    detection_t expected;
    bit known;
    string figures;
    err_e result;
    logic [31:0] word;
    longint unsigned blank_cycle;
    small_identify_sequence();
    tracing = 1'b0;
    reg_write(REG_MARGIN, 32'hFFFF);

    // capture sizes at their extremes, the gain law and a playback limited at a quarter of full scale
    reg_write(chain_reg(chain, CH_PEAK_LIMIT), 32'h2000);
    small_identify_rolled_back("l64_n1024_gain", 6, 10, 1'b1);
    reg_write(chain_reg(chain, CH_PEAK_LIMIT), 32'h7FFF);
    small_identify_rolled_back("l32_n1024", 5, 10, 1'b0);
    small_identify_rolled_back("l1_n4096", 0, 12, 1'b0);
    small_identify_rolled_back("l1_n8192", 0, 13, 1'b0);

    // transmit blanking from the start of the first ILC capture
    set_ilc(2, 1'b0, 1, $clog2(samples), 0.75);
    reg_write(REG_CAP_REJECT_LIMIT, 32'(SMALL_REJECT_LIMIT));
    read_log();
    clear_hooks();
    blank_cycle = 0;
    u_plant.orx.blank_gain = 0.0;
    fork
      begin
        while (phase_now != PHASE_CAPTURE) @(posedge clk);
        blank_cycle = cycle;
        u_plant.blank(1'b1);
      end
    join_none
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    disable fork;
    u_plant.blank(1'b0);
    info("blanking", $sformatf("%0d %0d %0d", blank_cycle, job_end_cycle, result));
    if (blank_cycle == 0) fail("PHASE_CAPTURE never seen, nothing blanked");
    expect_small_error(result, ERR_CAP_REJECTS, PHASE_CAPTURE, "blanking");
    reg_read(REG_CAP_REJECTS, word);
    info("blanking_rejects", $sformatf("%h", word));
    if (word != {8'd0, 8'(SMALL_REJECT_LIMIT + 1), 8'd0, 8'd0}) begin
      fail($sformatf("blanking: CAP_REJECTS 0x%08h, expected %0d blanking rejections only", word,
                     SMALL_REJECT_LIMIT + 1));
    end
    expect_bank0_kept("blanking");

    // Steps that stay above 2/Jmax after a halving, at a PA gain of 1.6, with
    // the model's outcome on the same memoryless PA.
    read_detections("diverge.txt", steps);
    u_plant.pa[chain].gain = SMALL_DIVERGE_PA_GAIN;
    pa_small_gain = pa_small_gain * SMALL_DIVERGE_PA_GAIN;
    j_max = j_max * SMALL_DIVERGE_PA_GAIN;
    set_ilc(5, 1'b0, 2, $clog2(samples), 0.75);
    figures = "";
    foreach (steps[n]) begin
      if (steps[n].factor / real'(1 << steps[n].reruns) < 2.0) continue;
      write_step(chain, steps[n].factor / j_max);
      bound_expectation(steps[n], expected, known);
      if (!known) fail($sformatf("%.1f/Jmax: CH_LOOP_GAIN halves the step, which diverge.txt does not cover",
                                 steps[n].factor));
      steps[n] = expected;
      read_log();
      clear_hooks();
      start_job(JOB_IDENTIFY, chain);
      wait_job(400000, 1'b1, result);
      info("diverge_result", $sformatf("%.1f %0d", steps[n].factor, result));
      figures = {figures, $sformatf("; %.1f/Jmax code %0d", steps[n].factor, result)};
      if (steps[n].aborted) begin
        expect_small_error(result, ERR_DIVERGED, -1, $sformatf("%.1f/Jmax", steps[n].factor));
      end else begin
        read_log();
        if (result == ERR_DIVERGED || log_has(ERR_DIVERGED)) begin
          fail($sformatf("%.1f/Jmax: divergence logged, the model does not abort", steps[n].factor));
        end
      end
      expect_bank0_kept($sformatf("%.1f/Jmax", steps[n].factor));
    end
    finish({"rolled back at L = 64 N = 1024 with the gain law, L = 32 N = 1024, L = 1 N = 4096 and N = 8192; blanking ERR_CAP_REJECTS",
            figures}, 1'b0);
  endtask
