`include "ozk_tb_review_tasks.svh"

  // TRACK after a PA step at 20 dB ORx SNR, with the live segment 3 dB below
  // the load of the verification segment. A candidate may commit only when
  // its true NMSE beats the live set's by the margin.
  localparam real NOISY_SNR_DB = 20.0;
  localparam real NOISY_LOW_LOAD = 0.707946;
  localparam logic [31:0] NOISY_TRACK_MU = 32'h3F00_0000;
  localparam logic [15:0] NOISY_MARGIN = 16'h1425;

  task automatic test_track_noisy();
    err_e result;
    logic [31:0] status;
    logic [31:0] theta[64];
    logic [31:0] live_err;
    logic [31:0] live_ref;
    logic [31:0] cand_err;
    logic [31:0] cand_ref;
    real identify_live_db;
    real identify_cand_db;
    real live_true_db;
    real after_true_db;
    real live_read_db;
    real cand_read_db;
    real margin_db;
    real identify_true_db;
    int live_bank;
    bit switched;
    bring_up(2048, 2, 4, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    tracing = 1'b0;
    commit_first_set("identify", identify_live_db, identify_cand_db);
    read_decision_state("identify_");
    info("orx_signal_rms", $sformatf("%.9f", u_plant.orx.signal_rms));
    info("orx_width", $sformatf("%0d", u_plant.orx.width));
    pa_nmse(4096, identify_true_db);
    info("identify_true_db", $sformatf("%.3f", identify_true_db));

    // PA step of 0.1 dB and 1 degree, then the true NMSE of the live set at full load
    u_plant.step(chain, 0.1, 1.0);
    u_plant.orx.snr_db = NOISY_SNR_DB;
    repeat (256) @(posedge clk);
    pa_nmse(4096, live_true_db);
    chain_status(status);
    live_bank = int'(status[1:0]) - 1;
    read_theta(chain, live_bank, theta);
    info("live_true_db", $sformatf("%.2f", live_true_db));

    reg_write(REG_TRACK_MU, NOISY_TRACK_MU);
    reg_write(REG_MARGIN, 32'(NOISY_MARGIN));
    margin_db = 10.0 * $log10(real'(NOISY_MARGIN) / real'(MARGIN_ONE));
    read_log();

    // live segment at -3 dB, back to full load once the fit has started
    scale_traffic(NOISY_LOW_LOAD);
    repeat (1024) @(posedge clk);
    clear_hooks();
    switched = 1'b0;
    start_job(JOB_TRACK, chain);
    fork
      begin
        // signed compare, phase_now starts at -1
        wait (phase_now >= int'(PHASE_FIT));
        scale_traffic(1.0);
        switched = 1'b1;
      end
    join_none
    wait_job(300000, 1'b1, result);
    disable fork;
    if (!switched) scale_traffic(1.0);
    read_log();
    reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), live_err);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), live_ref);
    reg_read(chain_reg(chain, CH_NMSE_CAND_ERR), cand_err);
    reg_read(chain_reg(chain, CH_NMSE_CAND_REF), cand_ref);
    live_read_db = nmse_db(live_err, live_ref);
    cand_read_db = nmse_db(cand_err, cand_ref);
    info("track", $sformatf("%0d %0d %.2f %.2f", result, switched, live_read_db, cand_read_db));
    read_decision_state("track_");
    if (!switched) fail("TRACK never reached PHASE_FIT, the load was not raised for the verification");
    if (result != ERR_NONE && result != ERR_NOT_BETTER) fail($sformatf("TRACK ended with code %0d", result));

    // true NMSE of whatever is live now, at full load
    wait_selection_settled(20000, status);
    repeat (256) @(posedge clk);
    pa_nmse(4096, after_true_db);
    info("after_true_db", $sformatf("%.2f", after_true_db));
    if (result == ERR_NONE && after_true_db > live_true_db - margin_db) begin
      fail($sformatf("TRACK committed a set at %.2f dB true NMSE over a live set at %.2f dB (registers: live %.2f dB, candidate %.2f dB, margin %.2f dB)",
                     after_true_db, live_true_db, live_read_db, cand_read_db, margin_db));
    end
    if (result == ERR_NOT_BETTER) begin
      expect_idle_chain(sel_e'(live_bank + 1), "rollback");
      expect_theta(theta, live_bank, "rollback");
    end
    finish($sformatf("live set %.2f dB true, TRACK code %0d with registers live %.2f dB and candidate %.2f dB, %.2f dB true after it",
                     live_true_db, result, live_read_db, cand_read_db, after_true_db), 1'b1);
  endtask
