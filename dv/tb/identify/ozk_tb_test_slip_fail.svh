  // Live captures that fail or are aborted while the slip check reads REF.
  // The slip check reads one REF word every slot round of a live shot, so a
  // watchdog or ABORT swept over three rounds or more meets one of its reads
  // between grant and data. Every failed MONITOR is followed by a normal one.

  localparam int FAIL_ORX_DELAY = 16;
  localparam int FAIL_AMPLITUDE = 12000;
  localparam int FAIL_SWEEP = 12;
  localparam int FAIL_WATCHDOG_OFFSETS[3] = '{32, 64, 280};
  localparam int FAIL_ABORT_OFFSETS[2] = '{48, 360};
  localparam logic [31:0] FAIL_WATCHDOG_RESET = 32'h0010_0000;
  localparam real FAIL_NMSE_SPREAD_DB = 1.0;
  localparam real FAIL_MODEL_TOLERANCE_DB = 0.2;
  localparam int FAIL_FIRST_WATCHDOGS = 280;
  localparam int FAIL_RESET_SWEEP = 24;
  localparam int FAIL_RESET_CLOCKS = 9;
  localparam int FAIL_SHOT_CLOCKS = 544;
  localparam real FAIL_ORX_ONE = 8192.0;

  longint unsigned fail_irq_edge;
  bit fail_watching;
  real fail_baseline_db;
  logic [31:0] fail_nmse[2];
  int fail_jobs;

  task automatic fail_watch_irq();
    forever begin
      @(posedge clk);
      if (fail_watching && irq && fail_irq_edge == 0) fail_irq_edge = cycle + 1;
    end
  endtask

  task automatic fail_read_nmse(output logic [31:0] words[2]);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), words[0]);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), words[1]);
  endtask

  // NMSE of the shot from REF and OBS read through the capture window, with
  // the programmed c, leaving out samples 0, 1 and the last three
  task automatic fail_model_nmse(output real nmse);
    int ref_i[];
    int ref_q[];
    int obs_i[2][];
    int obs_q[2][];
    real fit[2];
    real err;
    real norm;
    real c_re;
    real c_im;
    real y_re;
    real y_im;
    real dot_re;
    real dot_im;
    real energy_obs;
    real energy_ref;
    int bank;
    read_memory(CAP_MEM_REF, samples, ref_i, ref_q);

    // the bank the shot wrote correlates with REF at lag 0
    for (int b = 0; b < 2; b++) begin
      read_memory(b == 0 ? CAP_MEM_OBS0 : CAP_MEM_OBS1, samples, obs_i[b], obs_q[b]);
      dot_re = 0.0;
      dot_im = 0.0;
      energy_obs = 0.0;
      energy_ref = 0.0;
      for (int n = 0; n < samples; n++) begin
        dot_re += real'(obs_i[b][n]) * ref_i[n] + real'(obs_q[b][n]) * ref_q[n];
        dot_im += real'(obs_q[b][n]) * ref_i[n] - real'(obs_i[b][n]) * ref_q[n];
        energy_obs += real'(obs_i[b][n]) * obs_i[b][n] + real'(obs_q[b][n]) * obs_q[b][n];
        energy_ref += real'(ref_i[n]) * ref_i[n] + real'(ref_q[n]) * ref_q[n];
      end
      fit[b] = energy_obs > 0.0 ? (dot_re * dot_re + dot_im * dot_im) / (energy_obs * energy_ref) : 0.0;
    end
    bank = fit[1] > fit[0] ? 1 : 0;
    info("model_bank", $sformatf("%0d %.6f %.6f", bank, fit[0], fit[1]));

    c_re = real'(int'($floor(gain_re * GAIN_ONE + 0.5))) / GAIN_ONE;
    c_im = real'(int'($floor(gain_im * GAIN_ONE + 0.5))) / GAIN_ONE;
    err = 0.0;
    norm = 0.0;
    for (int n = 2; n < samples - 3; n++) begin
      y_re = (c_re * obs_i[bank][n] - c_im * obs_q[bank][n]) / FAIL_ORX_ONE;
      y_im = (c_re * obs_q[bank][n] + c_im * obs_i[bank][n]) / FAIL_ORX_ONE;
      err += (y_re - ref_i[n] / 32768.0) ** 2 + (y_im - ref_q[n] / 32768.0) ** 2;
      norm += (ref_i[n] / 32768.0) ** 2 + (ref_q[n] / 32768.0) ** 2;
    end
    nmse = 10.0 * $log10(err / norm);
  endtask

  // a MONITOR that must run normally
  task automatic fail_clean(input string where, input bit model);
    err_e result;
    logic [31:0] rejects;
    real live_db;
    real model_db;
    clear_hooks();
    start_job(JOB_MONITOR, chain);
    wait_job(20000, 1'b0, result);
    fail_jobs++;
    reg_read(REG_CAP_REJECTS, rejects);
    fail_read_nmse(fail_nmse);
    read_log();
    live_db = nmse_db(fail_nmse[0], fail_nmse[1]);
    info({where, "_monitor"}, $sformatf("%0d %h %.3f %0d", result, rejects, live_db, last_job_clocks));
    if (result != ERR_NONE) fail($sformatf("%s: MONITOR ended with code %0d", where, result));
    if (!last_irq_status[IRQ_JOB_DONE]) fail($sformatf("%s: MONITOR raised no JOB_DONE", where));
    if (log_entries.size() != 0) fail($sformatf("%s: %0d log entries after a normal MONITOR, the first with code %0d",
                                                where, log_entries.size(), log_entries[0].code));
    if (rejects != '0) fail($sformatf("%s: CAP_REJECTS 0x%08h", where, rejects));
    if (model) begin
      fail_model_nmse(model_db);
      info({where, "_model"}, $sformatf("%.3f", model_db));
      if (live_db > model_db + FAIL_MODEL_TOLERANCE_DB || live_db < model_db - FAIL_MODEL_TOLERANCE_DB) begin
        fail($sformatf("%s: NMSE register %.2f dB, %.2f dB from REF and OBS", where, live_db, model_db));
      end
      fail_baseline_db = model_db;
    end else if (live_db > fail_baseline_db + FAIL_NMSE_SPREAD_DB || live_db < fail_baseline_db - FAIL_NMSE_SPREAD_DB) begin
      fail($sformatf("%s: NMSE %.2f dB, the first MONITOR measured %.2f dB", where, live_db, fail_baseline_db));
    end
  endtask

  // the failed MONITOR writes no norms and raises no alarm
  task automatic fail_expect_nothing(input string where, input logic [31:0] kept[2]);
    logic [31:0] rejects;
    logic [31:0] after[2];
    reg_read(REG_CAP_REJECTS, rejects);
    fail_read_nmse(after);
    if (rejects != '0) fail($sformatf("%s: CAP_REJECTS 0x%08h", where, rejects));
    if (after[0] != kept[0] || after[1] != kept[1]) begin
      fail($sformatf("%s: live NMSE registers changed from %h %h to %h %h", where, kept[0], kept[1], after[0],
                     after[1]));
    end
    if (last_irq_status[IRQ_NMSE_ALARM]) fail($sformatf("%s: NMSE alarm raised", where));
  endtask

  task automatic fail_watchdog(input int watchdog, input longint shot_offset, input bit model_next = 1'b0);
    err_e result;
    logic [31:0] kept[2];
    string where;
    where = $sformatf("watchdog_%0d", watchdog);
    fail_read_nmse(kept);
    reg_write(REG_CAP_WATCHDOG, 32'(watchdog));
    clear_hooks();
    start_job(JOB_MONITOR, chain);
    wait_job(20000, 1'b0, result);
    fail_jobs++;
    info(where, $sformatf("%0d %0d", result, last_job_clocks));
    expect_job_error(result, ERR_CAP_WATCHDOG, PHASE_CAPTURE, where);

    // The capture starts after the command and fails 2 clocks after its
    // watchdog, and the unwind of a capture takes at most 256 clocks. Without
    // a placed shot only the lower bound is checked.
    if (last_job_clocks < watchdog ||
        (shot_offset >= 0 && longint'(last_job_clocks) > longint'(watchdog) + 2 + shot_offset + 256)) begin
      fail($sformatf("%s: JOB_CLOCKS %0d, expected %0d to %0d", where, last_job_clocks, watchdog,
                     longint'(watchdog) + 2 + shot_offset + 256));
    end
    fail_expect_nothing(where, kept);
    reg_write(REG_CAP_WATCHDOG, FAIL_WATCHDOG_RESET);
    fail_clean({where, "_next"}, model_next);
  endtask

  task automatic fail_abort(input longint offset);
    err_e result;
    logic [31:0] kept[2];
    longint clocks;
    string where;
    where = $sformatf("abort_%0d", offset);
    fail_read_nmse(kept);
    clear_hooks();
    fail_irq_edge = 0;
    fail_watching = 1'b1;
    start_job(JOB_MONITOR, chain);
    while (longint'(cycle) < longint'(job_start_cycle) + offset) @(posedge clk);
    reg_write(REG_JOB_CMD, 32'(JOB_ABORT));
    abort_cycle = u_apb.last_done;
    wait_job(20000, 1'b0, result);
    fail_watching = 1'b0;
    fail_jobs++;
    clocks = longint'(fail_irq_edge) - longint'(abort_cycle);
    info(where, $sformatf("%0d %0d %0d", result, abort_cycle - job_start_cycle, clocks));
    expect_job_error(result, ERR_ABORTED, PHASE_CAPTURE, where);
    if (fail_irq_edge == 0) fail($sformatf("%s: interrupt never seen", where));
    else if (clocks > 256) fail($sformatf("%s: %0d clocks from the ABORT to the interrupt, bound 256", where, clocks));
    fail_expect_nothing(where, kept);
    fail_clean({where, "_next"}, 1'b0);
  endtask

  // a normal MONITOR whose shot is located in the chain input
  task automatic fail_locate(input string where, output longint shot_offset);
    pair_t pairs[$];
    int start;
    int starts;
    driver[chain].log.delete();
    driver[chain].logging = 1'b1;
    fail_clean(where, 1'b0);
    driver[chain].logging = 1'b0;
    locate_ref(chain, pairs, start, starts);
    shot_offset = -1;
    if (start < 0 || pairs[0] != driver[chain].log[start].pair) begin
      fail($sformatf("%s: REF is not a run of the chain input", where));
      return;
    end
    shot_offset = longint'(driver[chain].log[start].cycle) - longint'(job_start_cycle);
    info({where, "_shot_offset"}, $sformatf("%0d", shot_offset));
  endtask

  task automatic fail_aborts(input longint shot_offset);
    for (int a = 0; a < 2; a++) begin
      for (int k = 0; k < FAIL_SWEEP; k++) fail_abort(shot_offset + FAIL_ABORT_OFFSETS[a] + k);
    end
  endtask

  task automatic fail_program();
    reg_write(REG_IRQ_ENABLE, 32'h3);
    reg_write(REG_ILC_CTRL, 32'd1 | (32'd10 << 12));
    write_alignment(chain, 1.0);
    if (align_delay != 70) fail($sformatf("loop delay %0d, expected 70", align_delay));
  endtask

  task automatic test_slip_fail();
    longint settled_offset;
    longint steered_offset;
    chain = 0;
    open_files();
    samples = 1024;
    fail_jobs = 0;
    fail_watching = 1'b0;
    configure_plant(1'b1, 40.0, FAIL_ORX_DELAY, 0.0, 0.9, 30.0);
    foreach (driver[k]) begin
      driver[k].source = SOURCE_RANDOM;
      driver[k].amplitude = FAIL_AMPLITUDE;
      driver[k].valid_percent = 100;
    end
    fork
      fail_watch_irq();
    join_none
    repeat (200) @(posedge clk);

    // The first MONITOR after a reset settles the receiver within its
    // capture and fails on the watchdog, and the next one must run normally.
    // Each watchdog value starts from its own reset.
    for (int k = 0; k < FAIL_RESET_SWEEP; k++) begin
      if (k > 0) begin
        reset_dut(FAIL_RESET_CLOCKS);
        repeat (16) @(posedge clk);
      end
      fail_program();
      fail_watchdog(FAIL_FIRST_WATCHDOGS + k, -1, k == 0);
    end

    // With the ORx left on the chain every MONITOR takes its shot at the
    // same distance from its command. The watchdog counts from the capture
    // start, a few clocks after the command.
    fail_locate("settled", settled_offset);
    if (settled_offset < 0) begin
      finish("no shot located");
      return;
    end
    for (int w = 0; w < 3; w++) begin
      for (int k = 0; k < FAIL_SWEEP; k++) begin
        fail_watchdog(int'(settled_offset) + FAIL_WATCHDOG_OFFSETS[w] + k, settled_offset);
      end
    end
    fail_aborts(settled_offset);

    // With ORX_SELECT on another chain every MONITOR settles the receiver
    // first, as the first one after reset does. The watchdog then steps by
    // one clock over the whole shot.
    reg_write(REG_CAP_CTRL, 32'd1);
    fail_locate("steered", steered_offset);
    if (steered_offset < 0) begin
      finish("no shot located");
      return;
    end
    for (int k = 0; k < FAIL_SHOT_CLOCKS; k++) fail_watchdog(int'(steered_offset) + k, steered_offset);
    fail_aborts(steered_offset);
    reg_write(REG_CAP_CTRL, 32'd0);

    fail_clean("last", 1'b1);
    finish($sformatf("%0d MONITOR jobs, shot %0d and %0d clocks after the command, NMSE %.2f dB from REF and OBS",
                     fail_jobs, settled_offset, steered_offset, fail_baseline_db));
  endtask
