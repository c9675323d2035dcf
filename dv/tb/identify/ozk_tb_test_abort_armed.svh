`include "ozk_tb_corner_tasks.svh"

  // ABORT of an armed trial with the slot strobes stopped and the strobe
  // timeout off. The job must end within 256 clocks and keep the live set.
  localparam int ARMED_ABORT_BOUND = 256;

  longint unsigned armed_irq_edge;
  bit armed_watch;

  // the interrupt edge is counted as abort_phases counts it
  task automatic watch_armed_irq();
    forever begin
      @(posedge clk);
      if (armed_watch && irq && armed_irq_edge == 0) armed_irq_edge = cycle + 1;
    end
  endtask

  // The trace runs from the job start to the end of one traffic period after
  // the job. score_identify.py compares the pairs after the ABORT with the
  // model's actuator on the LUTs of the committed theta and looks for pairs
  // of the candidate.
  task automatic abort_armed(input job_e job, inout string figures);
    err_e result;
    logic [31:0] status;
    logic [31:0] timeouts_before;
    logic [31:0] timeouts_after;
    longint unsigned deadline;
    longint unsigned armed_read;
    longint clocks;
    int count;
    int shadow;
    bit armed;
    sel_e sel_at_abort;
    string where;
    string prefix;

    where = $sformatf("ABORT of the armed trial of job %0d", job);
    prefix = job == JOB_TRACK ? "armed_track" : "armed_identify";
    clear_hooks();
    reg_read(chain_reg(chain, CH_TIMEOUT_COUNT), timeouts_before);
    tracing = 1'b1;
    start_job(job, chain);

    // strobes stop once the fit runs, the ABORT goes out once the trial is armed
    armed = 1'b0;
    deadline = cycle + 300000;
    while (!armed && !irq && cycle < deadline) begin
      poll_status();
      if (phase_now == PHASE_SOLVE && driver[chain].slot_pairs != 1 << 30) begin
        driver[chain].slot_pairs = 1 << 30;
      end
      chain_status(status);
      if (trial_e'(status[13:12]) == TRIAL_ARMED) begin
        armed_read = u_apb.last_done;
        armed_irq_edge = 0;
        armed_watch = 1'b1;
        reg_write(REG_JOB_CMD, 32'(JOB_ABORT));
        abort_cycle = u_apb.last_done;
        sel_at_abort = sel_e'(status[3:2]);
        armed = 1'b1;
      end
    end
    if (!armed) begin
      fail($sformatf("%s: the trial was never seen armed, phase %0d", where, phase_now));
      wait_job(300000, 1'b0, result);
      tracing = 1'b0;
      return;
    end
    if (driver[chain].slot_pairs != 1 << 30) fail($sformatf("%s: strobes were not stopped", where));

    wait_job(300000, 1'b0, result);
    armed_watch = 1'b0;
    clocks = longint'(armed_irq_edge) - longint'(abort_cycle);
    reg_read(chain_reg(chain, CH_TIMEOUT_COUNT), timeouts_after);
    info("abort_armed", $sformatf("%0d %0d %0d %0d", job, result, clocks, sel_at_abort));
    info({prefix, "_read"}, $sformatf("%0d", armed_read));
    info({prefix, "_abort"}, $sformatf("%0d", abort_cycle));
    info({prefix, "_irq"}, $sformatf("%0d", armed_irq_edge));
    figures = {figures, $sformatf(" %0d:%0d", job, clocks)};

    if (result != ERR_ABORTED) fail($sformatf("%s: job ended with code %0d", where, result));
    if (!last_irq_status[IRQ_JOB_ERROR]) fail($sformatf("%s: no JOB_ERROR interrupt", where));
    if (armed_irq_edge == 0) fail($sformatf("%s: interrupt never seen", where));
    else if (clocks > ARMED_ABORT_BOUND) begin
      fail($sformatf("%s: %0d clocks from the ABORT to the interrupt, bound %0d", where, clocks,
                     ARMED_ABORT_BOUND));
    end
    if (timeouts_after != timeouts_before) fail($sformatf("%s: CH_TIMEOUT_COUNT moved", where));
    read_log();
    count = 0;
    foreach (log_entries[n]) if (log_entries[n].code == ERR_ABORTED) count++;
    if (count != 1) fail($sformatf("%s: %0d ERR_ABORTED log entries", where, count));
    if (!log_has(ERR_ABORTED, PHASE_TRIAL)) fail($sformatf("%s: no ERR_ABORTED entry in PHASE_TRIAL", where));

    // the candidate stays loaded and unowned, never committed
    chain_status(status);
    shadow = int'(status[14]);
    if (bank_state_e'(status[4+2*shadow+:2]) != BANK_LOADED) begin
      fail($sformatf("%s: candidate bank %0d state %0d", where, shadow, status[4+2*shadow+:2]));
    end
    if (owner_e'(status[8+2*shadow+:2]) != OWNER_NONE) begin
      fail($sformatf("%s: candidate bank %0d owner %0d", where, shadow, status[8+2*shadow+:2]));
    end

    // candidate LUT and the yd it played, for the scoring
    dump_lut(chain, {prefix, "_cand_lut.txt"});
    if (job == JOB_IDENTIFY) dump_capture(CAP_MEM_REF, samples, {prefix, "_ref.txt"});

    // traffic with strobes again, on the live set
    driver[chain].slot_count = 0;
    driver[chain].slot_pairs = 64;
    expect_chain_kept(prefix, 1'b1, 1'b0);
    run_traffic(samples, {prefix, "_traffic"});
    tracing = 1'b0;
  endtask

  task automatic test_abort_armed();
    string figures;
    bring_up(2048, 0, 2, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    commit_reference();
    dump_theta(chain, 0, "theta0.txt");
    tracing = 1'b0;

    // no candidate can win and no change is applied without a strobe
    reg_write(REG_MARGIN, 32'hFFFF);
    reg_write(REG_STROBE_TIMEOUT, 32'd0);
    keep_chain();
    armed_watch = 1'b0;
    fork
      watch_armed_irq();
    join_none
    figures = "job:clocks";
    abort_armed(JOB_TRACK, figures);
    abort_armed(JOB_IDENTIFY, figures);
    finish(figures, 1'b1);
  endtask
