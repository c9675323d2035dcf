  // An IDENTIFY rolled back, then a TRACK that must scale with the live bank's slope table

  localparam real ROLLBACK_GAIN_DB = -0.8;
  localparam real ROLLBACK_PHASE_DEG = 6.0;

  // Waits for the job like wait_job and calls step_back once the job shows
  // PHASE_TRIAL, that is after the fit and before the verification capture.
  task automatic wait_job_trial_step(input longint unsigned limit, output err_e result,
                                     output bit stepped);
    longint unsigned deadline;
    deadline = cycle + limit;
    stepped = 1'b0;
    while (!irq && cycle < deadline) begin
      poll_status();
      run_hooks();
      if (!stepped && phase_now == PHASE_TRIAL) begin
        u_plant.pa[chain].step(0.0, 0.0);
        stepped = 1'b1;
        info("step_back", $sformatf("%0d", cycle));
      end
    end
    wait_job(limit, 1'b1, result);
  endtask

  task automatic test_small_rollback();
    err_e result;
    logic [31:0] margin;
    int identified[LUT_NODES];
    int live_slopes[LUT_NODES];
    int rejected[LUT_NODES];
    int apart;
    bit stepped;

    small_identify_sequence();
    read_slope_table(chain, 0, "slope_identify.txt", identified);

    // The second fit is made on a PA stepped in gain and phase, so its slope
    // table differs from the live one. The PA steps back before the
    // verification, and MARGIN = 0xFFFF makes the rollback certain.
    reg_read(REG_MARGIN, margin);
    u_plant.pa[chain].step(ROLLBACK_GAIN_DB, ROLLBACK_PHASE_DEG);
    info("pa_step", $sformatf("%.2f %.2f", ROLLBACK_GAIN_DB, ROLLBACK_PHASE_DEG));
    run_traffic(2 * samples, "stepped");
    reg_write(REG_MARGIN, 32'hFFFF);
    clear_hooks();
    lut_pending = 1'b1;
    lut_path = "identify2_lut.txt";
    start_job(JOB_IDENTIFY, chain);
    wait_job_trial_step(500000, result, stepped);
    info("identify2_result", $sformatf("%0d", result));
    info("identify2_fit_phases", fit_phases);
    if (!stepped) fail("the second IDENTIFY never showed PHASE_TRIAL");
    if (result != ERR_NOT_BETTER) fail($sformatf("second IDENTIFY ended with code %0d", result));
    if (lut_pending) fail("second IDENTIFY never showed PHASE_VERIFY, LUT not read");
    expect_idle_chain(SEL_BANK0, "identify2");
    reg_write(REG_MARGIN, margin);
    read_log();

    // the live table is kept, the rejected one stays in the shadow bank
    expect_slope_valid(chain, 0, 1'b1, "after the rollback");
    expect_slope_valid(chain, 1, 1'b1, "after the rollback");
    read_slope_table(chain, 0, "slope_live.txt", live_slopes);
    read_slope_table(chain, 1, "slope_rejected.txt", rejected);
    apart = 0;
    foreach (live_slopes[n]) begin
      if (live_slopes[n] != identified[n]) begin
        fail($sformatf("live slope node %0d reads %0d after the rollback, %0d before", n,
                       live_slopes[n], identified[n]));
      end
      if (rejected[n] != live_slopes[n]) apart++;
    end
    info("slope_apart", $sformatf("%0d", apart));
    if (apart == 0) fail("the rejected fit has the live slope table, so the test tells nothing apart");

    small_track_sequence(1, 1'b0);
    tracing = 1'b0;
    finish($sformatf("IDENTIFY rolled back with %0d of 64 slopes apart from the live table, then TRACK",
                     apart), 1'b1);
  endtask
