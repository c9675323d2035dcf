`include "ozk_tb_corner_tasks.svh"

  // The live captures of TRACK and MONITOR are checked for a slip once the
  // alignment is known. Without a slip no live capture may reject anything,
  // and with the ORx one sample late every shot is a slip.
  localparam int LIVE_REJECT_LIMIT = 3;

  task automatic expect_no_rejects(input string where);
    info({where, "_rejects_seen"}, $sformatf("%h", rejects_seen));
    if (rejects_seen != '0) begin
      fail($sformatf("%s: live captures rejected overrange %0d, gap %0d, blanking %0d, slip %0d",
                     where, rejects_seen[7:0], rejects_seen[15:8], rejects_seen[23:16],
                     rejects_seen[31:24]));
    end
  endtask

  // ORx one sample late from the first poll that shows the phase until the job ends
  task automatic slipped_job(input job_e job, input phase_e slip_phase, output err_e result,
                             output longint unsigned slip_cycle);
    clear_hooks();
    slip_cycle = 0;
    start_job(job, chain);
    fork
      begin
        at_phase(slip_phase, -1, slip_cycle);
        u_plant.slip(1);
      end
    join_none
    wait_job(300000, 1'b1, result);
    disable fork;
    if (slip_cycle != 0) u_plant.slip(-1);
  endtask

  task automatic test_live_slip();
    err_e result;
    real live_db;
    real cand_db;
    longint unsigned slip_cycle;
    logic [31:0] nmse_before[2];
    logic [31:0] nmse_after[2];
    bring_up(2048, 2, 4, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    tracing = 1'b0;
    commit_first_set("identify", live_db, cand_db);
    reg_write(REG_CAP_REJECT_LIMIT, 32'(LIVE_REJECT_LIMIT));

    // MONITOR and TRACK without a slip
    clear_hooks();
    rejects_watch = 1'b1;
    start_job(JOB_MONITOR, chain);
    wait_job(50000, 1'b1, result);
    info("monitor_clean", $sformatf("%0d", result));
    if (result != ERR_NONE) fail($sformatf("MONITOR without a slip ended with code %0d", result));
    expect_no_rejects("monitor_clean");

    u_plant.step(chain, 0.1, 1.0);
    repeat (256) @(posedge clk);
    clear_hooks();
    rejects_watch = 1'b1;
    start_job(JOB_TRACK, chain);
    wait_job(300000, 1'b1, result);
    info("track_clean", $sformatf("%0d", result));
    if (result != ERR_NONE && result != ERR_NOT_BETTER) begin
      fail($sformatf("TRACK without a slip ended with code %0d", result));
    end
    if (!phase_seen[PHASE_VERIFY]) fail("TRACK without a slip never showed PHASE_VERIFY");
    expect_no_rejects("track_clean");
    read_log();

    // MONITOR with a slip
    keep_chain();
    reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), nmse_before[0]);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), nmse_before[1]);
    slipped_job(JOB_MONITOR, PHASE_CAPTURE, result, slip_cycle);
    info("monitor_slip", $sformatf("%0d %0d", slip_cycle, result));
    if (slip_cycle == 0) fail("MONITOR never showed PHASE_CAPTURE, no slip");
    expect_job_error(result, ERR_CAP_REJECTS, PHASE_CAPTURE, "monitor_slip");
    expect_rejects(0, 0, 0, LIVE_REJECT_LIMIT + 1, "monitor_slip");
    if (last_irq_status[IRQ_NMSE_ALARM]) fail("monitor_slip: NMSE alarm raised without an NMSE");
    reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), nmse_after[0]);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), nmse_after[1]);
    if (nmse_after[0] != nmse_before[0] || nmse_after[1] != nmse_before[1]) begin
      fail($sformatf("monitor_slip: live NMSE registers changed from %h %h to %h %h", nmse_before[0],
                     nmse_before[1], nmse_after[0], nmse_after[1]));
    end
    expect_chain_kept("monitor_slip");

    // TRACK with a slip in its first live capture
    keep_chain();
    slipped_job(JOB_TRACK, PHASE_CAPTURE, result, slip_cycle);
    info("track_capture_slip", $sformatf("%0d %0d", slip_cycle, result));
    if (slip_cycle == 0) fail("TRACK never showed PHASE_CAPTURE, no slip");
    expect_job_error(result, ERR_CAP_REJECTS, PHASE_CAPTURE, "track_capture_slip");
    expect_rejects(0, 0, 0, LIVE_REJECT_LIMIT + 1, "track_capture_slip");
    expect_chain_kept("track_capture_slip");

    // TRACK with a slip from the flip before its first live segment
    keep_chain();
    slipped_job(JOB_TRACK, PHASE_TRIAL, result, slip_cycle);
    info("track_segment_slip", $sformatf("%0d %0d", slip_cycle, result));
    if (slip_cycle == 0) fail("TRACK never showed PHASE_TRIAL, no slip");
    expect_job_error(result, ERR_CAP_REJECTS, PHASE_VERIFY, "track_segment_slip");
    expect_rejects(0, 0, 0, LIVE_REJECT_LIMIT + 1, "track_segment_slip");
    expect_chain_kept("track_segment_slip", 1'b1);

    finish("MONITOR and TRACK kept every live capture without a slip; with a one-sample slip MONITOR, the first TRACK capture and a TRACK segment ended with ERR_CAP_REJECTS and kept the live set");
  endtask
