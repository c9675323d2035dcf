`include "ozk_tb_review_tasks.svh"

  // A re-identification at a peak |yd| of 0.3 of full scale verifies only the
  // lower LUT nodes, so it must not replace a set verified at full drive.
  localparam real LOW_DRIVE_PEAK = 0.3;

  task automatic test_low_drive();
    err_e result;
    logic [31:0] status;
    logic [31:0] theta[64];
    real full_live_db;
    real full_cand_db;
    real peak;
    real full_true_db;
    real after_true_db;
    int live_bank;
    logic [31:0] tolerance;
    bring_up(2048, 1, 4, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    tracing = 1'b0;
    commit_first_set("full", full_live_db, full_cand_db);
    chain_status(status);
    live_bank = int'(status[1:0]) - 1;
    read_theta(chain, live_bank, theta);
    info("live_bank", $sformatf("%0d", live_bank));
    read_decision_state("full_");
    dump_window(CAP_MEM_REF, samples, "full_ref.txt");
    reg_read(REG_PEAK_TOLERANCE, tolerance);
    info("peak_tolerance", $sformatf("%0d", tolerance));
    pa_nmse(4096, full_true_db);

    // low drive, same margin of 0 dB
    traffic_original = driver[chain].samples;
    peak = traffic_peak();
    scale_traffic(LOW_DRIVE_PEAK * 32768.0 / peak);
    info("full_peak", $sformatf("%.1f", peak));
    repeat (1024) @(posedge clk);
    read_log();
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    read_log();
    read_nmse("low_");
    info("low_result", $sformatf("%0d", result));
    read_decision_state("low_");
    dump_window(CAP_MEM_REF, samples, "low_ref.txt");
    chain_status(status);

    // the full-drive figure of whatever is live now
    scale_traffic(1.0);
    wait_selection_settled(20000, status);
    repeat (256) @(posedge clk);
    pa_nmse(4096, after_true_db);
    if (result == ERR_NONE) begin
      fail($sformatf("the set identified at peak %.2f of full scale committed (full-drive NMSE %.2f dB before, %.2f dB after)",
                     LOW_DRIVE_PEAK, full_true_db, after_true_db));
    end
    expect_idle_chain(sel_e'(live_bank + 1), "low drive");
    expect_theta(theta, live_bank, "low drive");
    finish($sformatf("full drive %.2f dB true, low-drive IDENTIFY code %0d, full drive %.2f dB true after it",
                     full_true_db, result, after_true_db), 1'b1);
  endtask
