`include "ozk_tb_align_tasks.svh"

  // Slip check at a loop fraction near one half, on five tones that leave
  // little lag-0 power once the ORx has slipped by one sample

  localparam int TONE_CHAIN = 1;
  localparam int TONE_ORX_DELAY = 18;
  localparam real TONE_ORX_FRAC = 0.494;
  localparam real TONE_ORX_FRAC_ABOVE = 0.52;
  localparam int TONE_FIRST_LAG = 52;
  localparam int TONE_LAGS = 48;
  localparam int TONE_REJECT_LIMIT = 3;

  // no ORx noise beyond the ADC
  task automatic tone_bring_up(input int log2_l);
    string path;
    string name;
    int fd;
    int flag;
    real gain_value;
    real low;
    real high;
    bit found;
    chain = TONE_CHAIN;
    open_files();
    configure_plant(1'b0, 300.0, TONE_ORX_DELAY, TONE_ORX_FRAC, 0.9, 30.0);
    signal_name = "corner_tones_4096";
    samples = 1024;
    driver[chain].load({case_dir, "/", signal_name, ".hex"});
    driver[chain].source = SOURCE_FILE;
    driver[chain].valid_percent = 100;
    driver[chain].slot_pairs = 64;
    path = {case_dir, "/corner_tones.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    found = 1'b0;
    while ($fscanf(fd, "%s %d %f %f %f", name, flag, gain_value, low, high) == 5) begin
      if (name == signal_name && flag == 0) begin
        pa_small_gain = gain_value;
        j_min = low;
        j_max = high;
        found = 1'b1;
      end
    end
    $fclose(fd);
    if (!found) $fatal(1, "no gains for %s in %s", signal_name, path);
    info("signal", signal_name);
    info("samples", $sformatf("%0d", samples));
    info("jmax", $sformatf("%.9f", j_max));
    info("loop_frac", $sformatf("%.3f", TONE_ORX_FRAC));
    tracing = 1'b1;
    repeat (200) @(posedge clk);

    reg_write(REG_IRQ_ENABLE, 32'h3);
`ifndef OZK_TB_SMALL
    // Five tones leave the GMP basis close to singular. The condition and
    // norm limits are set out of reach, so that the fit cannot end the job
    // before the baseline has been captured.
    write_datapath(chain);
    reg_write(REG_SOLVER_LOADING, SOLVER_LOADING);
    reg_write(REG_SOLVER_COND_LIMIT, 32'h7149_F2CA);
    reg_write(REG_SOLVER_NORM_LIMIT, 32'h7149_F2CA);
`endif
    reg_write(chain_reg(chain, CH_PEAK_LIMIT), 32'hFFFF);
    set_estimate(1, log2_l, $clog2(samples), 1'b0);
    write_step(chain, 1.0 / j_max);
    set_window(TONE_FIRST_LAG, TONE_LAGS);
    reg_write(REG_CAP_SETTLE, 32'd256);
  endtask

  // MONITOR with its live shots logged at the chain port
  task automatic tone_monitor(input string where, output err_e result, output int start,
                              output logic [31:0] rejects);
    pair_t pairs[$];
    int starts;
    driver[chain].log.delete();
    driver[chain].logging = 1'b1;
    clear_hooks();
    start_job(JOB_MONITOR, chain);
    wait_job(50000, 1'b1, result);
    driver[chain].logging = 1'b0;
    reg_read(REG_CAP_REJECTS, rejects);
    locate_ref(chain, pairs, start, starts);
    info(where, $sformatf("%0d %h %0d %0d", result, rejects, start < 0 ? 0 : driver[chain].log[start].cycle,
                          job_start_cycle));
    if (start < 0) fail($sformatf("%s: REF is not a run of the chain input", where));
    else if (pairs[0] != driver[chain].log[start].pair) fail($sformatf("%s: REF pair 0 is not the chain's", where));
  endtask

  // A clean MONITOR places its shot relative to the command. In the next one
  // the ORx is off by one sample from before the command until the last ORx
  // pair of that shot has arrived, about D/2 clocks after its last tap pair,
  // and a retake cannot start before 16 clocks after that.
  task automatic tone_monitors(input string prefix, input int step, inout string figures);
    localparam longint SHOT_TOLERANCE = 8;
    err_e result;
    int start;
    int starts;
    pair_t pairs[$];
    logic [31:0] rejects;
    longint offset;
    longint first_cycle;
    longint lead;
    longint restore_cycle;
    longint taken_cycle;
    bit restored;
    string where;
    where = {prefix, "early"};
    if (step > 0) where = {prefix, "late"};
    lead = 1 + longint'(estimate_delay) / 2;

    tone_monitor({where, "_clean"}, result, start, rejects);
    if (result != ERR_NONE) fail($sformatf("%s: clean MONITOR ended with code %0d", where, result));
    if (rejects != '0) fail($sformatf("%s: clean MONITOR rejected shots, CAP_REJECTS 0x%08h", where, rejects));
    if (start < 0) return;
    offset = longint'(driver[chain].log[start].cycle) - longint'(job_start_cycle);

    u_plant.slip(step);
    driver[chain].log.delete();
    driver[chain].logging = 1'b1;
    clear_hooks();
    start_job(JOB_MONITOR, chain);
    first_cycle = longint'(job_start_cycle) + offset;
    restore_cycle = first_cycle + lead + samples / 2 + SHOT_TOLERANCE;
    restored = 1'b0;
    fork
      begin
        while (longint'(cycle) < restore_cycle) @(posedge clk);
        u_plant.slip(-step);
        restored = 1'b1;
      end
    join_none
    wait_job(50000, 1'b1, result);
    disable fork;
    if (!restored) u_plant.slip(-step);
    driver[chain].logging = 1'b0;
    reg_read(REG_CAP_REJECTS, rejects);
    locate_ref(chain, pairs, start, starts);
    taken_cycle = start < 0 ? 0 : longint'(driver[chain].log[start].cycle);
    info({where, "_slip"}, $sformatf("%0d %h %0d %0d %0d %0d", result, rejects, first_cycle, restore_cycle,
                                     taken_cycle, restored));
    if (start < 0) begin
      fail($sformatf("%s: REF of the slipped MONITOR is not a run of the chain input", where));
      return;
    end
    if (taken_cycle <= first_cycle + SHOT_TOLERANCE && taken_cycle + SHOT_TOLERANCE >= first_cycle) begin
      fail($sformatf("%s: the first live shot (tap pairs from cycle %0d, ORx %0d sample off until cycle %0d) was accepted, CAP_REJECTS 0x%08h",
                     where, taken_cycle, step, restore_cycle, rejects));
    end else if (taken_cycle + lead <= restore_cycle) begin
      fail($sformatf("%s: REF of the MONITOR starts at cycle %0d, neither the first shot at %0d nor a retake after %0d",
                     where, taken_cycle, first_cycle, restore_cycle));
    end
    if (result != ERR_NONE) fail($sformatf("%s: slipped MONITOR ended with code %0d", where, result));
    if (rejects != {8'd1, 8'd0, 8'd0, 8'd0}) begin
      fail($sformatf("%s: CAP_REJECTS 0x%08h after one slipped shot, expected one slip", where, rejects));
    end
    figures = {figures, $sformatf(", %s: CAP_REJECTS 0x%08h, shot taken %0d clocks after the first", where,
                                  rejects, taken_cycle - first_cycle)};
  endtask

  task automatic tone_estimate(input string where, input bit scored);
    real expected;
    read_estimate({where, "_"});
    expected = loop_delay(0.0);
    if (scored) begin
      info("estimated_delay", $sformatf("%0d", estimate_delay));
      info("estimated_frac", $sformatf("%.9f", estimate_frac));
      info("estimated_c_re", $sformatf("%.12f", estimate_c_re));
      info("estimated_c_im", $sformatf("%.12f", estimate_c_im));
    end
    if (!estimate_known) fail($sformatf("%s: CH_ALIGN_DELAY.KNOWN clear after the estimate", where));
    if (estimate_frac < 0.4 || estimate_frac > 0.6) begin
      fail($sformatf("%s: estimate %0d + %.4f, plant %.4f, not near one half", where, estimate_delay,
                     estimate_frac, expected));
    end
  endtask

  // One IDENTIFY of a single repetition, so that its first capture has no
  // repetition to check, aborted once the estimate is written
  task automatic tone_identify(input string where);
    err_e result;
    set_estimate(1, 0, $clog2(samples), 1'b0);
    identify_to_update(60000, result);
    if (result != ERR_ABORTED || abort_phase >= 0) begin
      fail($sformatf("%s: IDENTIFY ended with code %0d before its update pass", where, result));
    end
    tone_estimate(where, 1'b0);
  endtask

  // The slipped shot is missed when the slip moves the signal about 1.5
  // samples from the window centre, late with the centre at D and early with
  // it at D + 1. The estimate sits on either side of one half at the two
  // loop fractions.
  task automatic test_slip_tone();
    err_e result;
    string figures;
    reg_write(REG_CAP_REJECT_LIMIT, 32'(TONE_REJECT_LIMIT));
`ifdef OZK_TB_SMALL
    tone_bring_up(0);
    tone_identify("identify");
    tracing = 1'b0;
`else
    // Baseline with repetition 1 slipped, scored against the logged ORx.
    // Without noise every clean repetition would repeat the last, and the
    // scoring could align the sum a few clocks off, so the ORx has some here.
    tone_bring_up(2);
    u_plant.orx.snr_db = 60.0;
    plan_repetition = '{1};
    plan_pair = '{0};
    plan_kind = '{EVENT_SLIP};
    run_baseline_capture(result);
    u_plant.orx.snr_db = 300.0;
    tone_estimate("identify", 1'b1);
`endif
    figures = $sformatf("estimate %0d + %.4f", estimate_delay, estimate_frac);

    // The ORx stays on the chain between jobs, so every MONITOR starts its
    // shot at the same distance from its command.
    reg_write(REG_CAP_CTRL, 32'(chain));
    repeat (2 * 256) @(posedge clk);
    tone_monitors("", 1, figures);
    tone_monitors("", -1, figures);

    u_plant.orx.set_frac(TONE_ORX_FRAC_ABOVE);
    info("loop_frac_above", $sformatf("%.3f", TONE_ORX_FRAC_ABOVE));
    tone_identify("identify_above");
    figures = {figures, $sformatf("; estimate %0d + %.4f", estimate_delay, estimate_frac)};
    tone_monitors("above_", 1, figures);
    tone_monitors("above_", -1, figures);
`ifdef OZK_TB_SMALL
    finish(figures);
`else
    finish({"baseline with one slipped repetition dumped; ", figures}, 1'b1);
`endif
  endtask
