`include "ozk_tb_review_tasks.svh"

  // A TRACK whose amplitude threshold lies above every sample fills no node
  localparam logic [15:0] PIVOT_THRESHOLD = 16'hFFFF;
  localparam logic [15:0] TRACK_THRESHOLD_RESET = 16'h0400;

  task automatic test_small_pivot();
    err_e result;
    logic [31:0] word;
    logic [31:0] status;
    real peak;
    small_commit_bank0(2, 1);
    small_keep_live();

    // largest |x| of the traffic, far below the threshold
    traffic_original = driver[chain].samples;
    peak = traffic_peak();
    info("traffic_peak", $sformatf("%.1f", peak));
    if (peak >= real'(PIVOT_THRESHOLD)) fail($sformatf("traffic peak %.1f reaches the threshold", peak));
    reg_write(REG_TRACK_AMP_THRESHOLD, 32'(PIVOT_THRESHOLD));
    reg_read(REG_TRACK_AMP_THRESHOLD, word);
    if (word != 32'(PIVOT_THRESHOLD)) fail($sformatf("TRACK_AMP_THRESHOLD reads %h", word));

    read_log();
    clear_hooks();
    start_job(JOB_TRACK, chain);
    wait_job(200000, 1'b1, result);
    info("pivot_result", $sformatf("%0d %0d", result, last_job_clocks));
    expect_small_error(result, ERR_PIVOT, PHASE_FIT, "pivot");
    if (last_irq_status[IRQ_JOB_DONE]) fail("pivot: JOB_DONE raised as well");
    if (!phase_seen[PHASE_FIT]) fail("pivot: PHASE_FIT never seen");
    if (phase_seen[PHASE_TRIAL] || phase_seen[PHASE_VERIFY]) fail("pivot: the candidate went to a trial");
    small_expect_live_kept("pivot", 1'b0);

    // the same TRACK at the reset threshold fills its nodes and commits against a MARGIN of 0
    reg_write(REG_TRACK_AMP_THRESHOLD, 32'(TRACK_THRESHOLD_RESET));
    read_log();
    clear_hooks();
    start_job(JOB_TRACK, chain);
    wait_job(200000, 1'b1, result);
    info("track_result", $sformatf("%0d %0d", result, last_job_clocks));
    read_log();
    if (result != ERR_NONE) fail($sformatf("TRACK at the reset threshold ended with code %0d", result));
    if (log_has(ERR_PIVOT)) fail("TRACK at the reset threshold logged ERR_PIVOT");
    expect_idle_chain(SEL_BANK1, "track");
    expect_slope_valid(chain, 1, 1'b1, "track");
    finish($sformatf("TRACK with TRACK_AMP_THRESHOLD 0x%04h over a traffic peak of %.0f: ERR_PIVOT in PHASE_FIT, live set kept; at 0x%04h: code %0d",
                     PIVOT_THRESHOLD, peak, TRACK_THRESHOLD_RESET, result), 1'b0);
  endtask
