`include "ozk_tb_review_tasks.svh"

  // A unity set loaded through the LUT window, verified and committed, has no
  // theta of its own, so TRACK must be refused and the live LUT kept.
  task automatic test_lut_load_track();
    err_e result;
    logic [31:0] status;
    logic [31:0] word;
    logic [31:0] theta[64];
    logic [31:0] shadow_before[BRANCHES*LUT_NODES];
    real first_live_db;
    real first_cand_db;
    int loaded_bank;
    int refused_writes;
    int mismatches;
    int shadow_changed;
    bit job_seen;
    logic [31:0] irq_seen;
    bring_up(2048, 0, 4, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    tracing = 1'b0;
    commit_first_set("identify", first_live_db, first_cand_db);
    chain_status(status);
    if (!status[17 + int'(status[1:0]) - 1]) fail("theta-valid flag of the committed bank clear after IDENTIFY");
    loaded_bank = int'(status[14]);
    read_log();

    // unity load into the shadow bank
    refused_writes = u_apb.errors;
    for (int k = 0; k < BRANCHES; k++) begin
      for (int node = 0; node < LUT_NODES; node++) begin
        reg_write(WIN_LUT_BASE + 16'(chain * 'h1000 + k * 'h100 + node * 4), k == 0 ? 32'h2000_0000 : 32'h0);
      end
    end
    if (u_apb.errors != refused_writes) fail("LUT window writes into the shadow bank were refused");
    chain_status(status);
    info("loaded_status", $sformatf("%h", status));
    if (bank_state_e'(status[4+2*loaded_bank+:2]) != BANK_LOADED) fail("shadow bank not loaded after the APB load");
    if (owner_e'(status[8+2*loaded_bank+:2]) != OWNER_APB) fail("shadow bank not owned by APB after the load");
    if (status[17+loaded_bank]) fail("theta-valid flag of the APB-loaded bank set");

    // A margin of 1/4096 lets the bypass-like unity set win against the fitted one.
    reg_write(REG_MARGIN, 32'h0001);
    clear_hooks();
    start_job(JOB_VERIFY, chain);
    wait_job(100000, 1'b1, result);
    read_log();
    read_nmse("verify_");
    if (result != ERR_NONE) fail($sformatf("VERIFY of the unity load ended with code %0d", result));
    expect_idle_chain(sel_e'(loaded_bank + 1), "verify");
    chain_status(status);
    if (bank_state_e'(status[4+2*loaded_bank+:2]) != BANK_COMMITTED) fail("verified load not committed");
    if (status[17+loaded_bank]) fail("theta-valid flag of the committed APB load set");
    read_theta(chain, loaded_bank, theta);
    for (int k = 0; k < BRANCHES; k++) begin
      for (int node = 0; node < LUT_NODES; node++) begin
        reg_read(WIN_LUT_BASE + 16'(chain * 'h1000 + k * 'h100 + node * 4), shadow_before[k*LUT_NODES+node]);
      end
    end
    repeat (64) @(posedge clk);
    record_period(samples / 2);

    // commanded TRACK
    clear_hooks();
    start_job(JOB_TRACK, chain);
    wait_job(100000, 1'b1, result);
    read_log();
    info("track_result", $sformatf("%0d", result));
    if (result != ERR_NO_COMMITTED) fail($sformatf("TRACK from a live APB load ended with code %0d, expected ERR_NO_COMMITTED", result));
    if (!last_irq_status[IRQ_JOB_ERROR]) fail("refused TRACK raised no JOB_ERROR");
    if (!log_has(ERR_NO_COMMITTED, PHASE_IDLE)) fail("no ERR_NO_COMMITTED log entry in PHASE_IDLE");
    expect_idle_chain(sel_e'(loaded_bank + 1), "track");
    expect_theta(theta, loaded_bank, "refused TRACK");
    compare_period("refused TRACK", mismatches);

    // timer visits with only TRACK enabled find nothing to run
    reg_write(REG_TIMER_INTERVAL, 32'd3000);
    reg_write(REG_AUTO_CTRL, 32'h0000_0101);
    job_seen = 1'b0;
    for (int n = 0; n < 1500; n++) begin
      reg_read(REG_JOB_STATUS, word);
      if (word[0]) job_seen = 1'b1;
      repeat (6) @(posedge clk);
    end
    reg_write(REG_AUTO_CTRL, 32'h0);
    reg_read(REG_IRQ_STATUS, irq_seen);
    read_log();
    info("timer", $sformatf("%0d %h %0d", job_seen, irq_seen, log_entries.size()));
    if (job_seen) fail("a timer visit started a job on a chain that cannot be tracked");
    if (irq_seen[1:0] != 2'b00) fail($sformatf("timer visits raised IRQ_STATUS %h", irq_seen));
    expect_idle_chain(sel_e'(loaded_bank + 1), "timer");
    expect_theta(theta, loaded_bank, "timer visits");

    shadow_changed = 0;
    for (int k = 0; k < BRANCHES; k++) begin
      for (int node = 0; node < LUT_NODES; node++) begin
        reg_read(WIN_LUT_BASE + 16'(chain * 'h1000 + k * 'h100 + node * 4), word);
        if (word != shadow_before[k*LUT_NODES+node]) shadow_changed++;
      end
    end
    if (shadow_changed != 0) fail($sformatf("%0d nodes of the shadow bank changed", shadow_changed));
    repeat (64) @(posedge clk);
    compare_period("timer visits", mismatches);
    finish($sformatf("IDENTIFY %.1f dB, unity load committed by VERIFY, TRACK code %0d, timer visits %0s, live output %0s",
                     first_cand_db, result, job_seen ? "ran a job" : "skipped",
                     mismatches == 0 ? "unchanged" : "changed"));
  endtask
