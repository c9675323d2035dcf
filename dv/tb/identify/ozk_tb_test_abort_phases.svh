`include "ozk_tb_corner_tasks.svh"

  // ABORT in every phase of IDENTIFY, TRACK, REF_CAPTURE and MONITOR, timed
  // from the ABORT write to the interrupt against T <= 256 + W
  localparam int ABORT_LAGS = 16;
  localparam int ABORT_STROBE_TIMEOUT = 20000;

  longint unsigned irq_edge;
  int strobe_stop_phase;
  bit strobes_stopped;

  // Both ends are counted as the edge that starts a cycle, as last_done is.
  task automatic watch_irq();
    forever begin
      @(posedge clk);
      if (irq && irq_edge == 0) irq_edge = cycle + 1;
    end
  endtask

  // slot strobes stop when the job reaches strobe_stop_phase
  task automatic stop_strobes();
    forever begin
      @(posedge clk);
      if (strobe_stop_phase >= 0 && phase_now == strobe_stop_phase && !strobes_stopped) begin
        driver[chain].slot_pairs = 1 << 30;
        strobes_stopped = 1'b1;
      end
    end
  endtask

  function automatic longint abort_bound(job_e job, int phase);
    longint wait_clocks;
    case (phase)
      PHASE_INIT, PHASE_UPDATE, PHASE_VERIFY: wait_clocks = samples / 2;
      PHASE_ALIGN: wait_clocks = 5000 * ((ABORT_LAGS + 2 + 15) / 16) + samples / 2 + 4000;
      PHASE_FIT, PHASE_SOLVE, PHASE_LUT: wait_clocks = 35000;
      PHASE_BASELINE: wait_clocks = job == JOB_VERIFY ? samples / 2 : 35000;
      PHASE_RESTORE: wait_clocks = job == JOB_IDENTIFY || job == JOB_VERIFY ? samples / 2 : 0;
      default: wait_clocks = 0;
    endcase
    return 256 + wait_clocks;
  endfunction

  // One job aborted in the given phase. With stop_phase set, slot strobes
  // stop when the job reaches that phase and resume after the job.
  task automatic abort_job(input job_e job, input int phase, input int stop_phase, inout string figures);
    err_e result;
    int count;
    int logged_phase;
    longint clocks;
    longint bound;
    string where;
    logic [31:0] timeouts_before;
    logic [31:0] timeouts_after;
    where = $sformatf("job %0d, ABORT in phase %0d", job, phase);
    if (stop_phase >= 0) where = {where, " without strobes"};
    clear_hooks();
    abort_phase = phase;
    irq_edge = 0;
    reg_read(chain_reg(chain, CH_TIMEOUT_COUNT), timeouts_before);
    strobes_stopped = 1'b0;
    strobe_stop_phase = stop_phase;
    start_job(job, chain);
    wait_job(200000, 1'b1, result);
    strobe_stop_phase = -1;
    driver[chain].slot_count = 0;
    driver[chain].slot_pairs = 64;
    reg_read(chain_reg(chain, CH_TIMEOUT_COUNT), timeouts_after);
    if (stop_phase >= 0 && !strobes_stopped) fail($sformatf("%s: phase %0d never seen, strobes not stopped", where, stop_phase));

    // the ABORT applies the flip back at once, so the strobe timeout never fires
    if (strobes_stopped && timeouts_after != timeouts_before) begin
      fail($sformatf("%s: CH_TIMEOUT_COUNT moved", where));
    end
    if (abort_phase >= 0) begin
      fail($sformatf("%s: phase never seen, job ended with code %0d", where, result));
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
    clocks = longint'(irq_edge) - longint'(abort_cycle);
    bound = abort_bound(job, logged_phase);
    info("abort", $sformatf("%0d %0d %0d %0d %0d %0d %0d", job, phase, stop_phase, logged_phase, result,
                            clocks, bound));
    figures = {figures, $sformatf(" %0d/%0d:%0d", job, logged_phase, clocks)};

    // from the decision on the job may finish first, with its own result
    if (phase >= PHASE_DECIDE && (result == ERR_NONE || result == ERR_NOT_BETTER) && count == 0) begin
      if (result == ERR_NONE && job != JOB_REF_CAPTURE && job != JOB_MONITOR) begin
        fail($sformatf("%s: the job committed against a margin of 0xFFFF", where));
      end
    end else begin
      if (result != ERR_ABORTED) fail($sformatf("%s: job ended with code %0d", where, result));
      if (!last_irq_status[IRQ_JOB_ERROR]) fail($sformatf("%s: no JOB_ERROR interrupt", where));
      if (count != 1) fail($sformatf("%s: %0d ERR_ABORTED log entries", where, count));
    end
    if (irq_edge == 0) fail($sformatf("%s: interrupt never seen", where));
    else if (clocks > bound) fail($sformatf("%s: %0d clocks from the ABORT to the interrupt, bound %0d", where, clocks, bound));
    expect_chain_kept($sformatf("abort_%0d_%0d", job, phase), 1'b1);
  endtask

  // a complete run of the job records its phases, then each is aborted
  task automatic abort_every_phase(input job_e job, inout string figures);
    err_e result;
    bit seen[16];
    string listed;
    clear_hooks();
    start_job(job, chain);
    wait_job(300000, 1'b1, result);
    read_log();
    seen = phase_seen;
    listed = "";
    foreach (seen[p]) if (seen[p]) listed = {listed, $sformatf(" %0d", p)};
    info("phases", $sformatf("%0d %0d%s", job, result, listed));
    if (result != ERR_NONE && result != ERR_NOT_BETTER) fail($sformatf("job %0d ended with code %0d", job, result));
    expect_chain_kept($sformatf("complete_%0d", job), 1'b1);
    for (int phase = PHASE_REF; phase <= PHASE_RESTORE; phase++) begin
      if (seen[phase]) abort_job(job, phase, -1, figures);
    end
  endtask

  task automatic test_abort_phases();
    string figures;
    bring_up(2048, 0, 2, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    reg_write(REG_STROBE_TIMEOUT, 32'(ABORT_STROBE_TIMEOUT));

    // IDENTIFY estimates the alignment, so PHASE_ALIGN is among its phases
    reg_write(REG_ILC_CTRL, 32'd2 | (32'($clog2(samples)) << 12));
    reg_write(REG_CAP_SEARCH_WINDOW, (32'(ABORT_LAGS) << 16) | 32'(align_delay - ABORT_LAGS / 2));
    commit_reference();
    tracing = 1'b0;

    // no candidate can win, so every job leaves bank 0 live
    reg_write(REG_MARGIN, 32'hFFFF);
    keep_chain();
    strobe_stop_phase = -1;
    fork
      watch_irq();
      stop_strobes();
    join_none
    figures = "job/phase:clocks";
    abort_every_phase(JOB_IDENTIFY, figures);
    abort_every_phase(JOB_TRACK, figures);
    abort_every_phase(JOB_REF_CAPTURE, figures);
    abort_every_phase(JOB_MONITOR, figures);

    // tracking trial with the slot strobes stopped, before and after its flip
    abort_job(JOB_TRACK, PHASE_TRIAL, PHASE_SOLVE, figures);
    abort_job(JOB_TRACK, PHASE_VERIFY, PHASE_VERIFY, figures);
    finish(figures, 1'b0);
  endtask
