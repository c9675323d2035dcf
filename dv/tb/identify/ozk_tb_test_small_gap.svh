  // ORx valid dropped from the first ILC capture until the job ends
  task automatic test_small_gap();
    err_e result;
    longint unsigned gap_cycle;
    small_commit_bank0(2, 1);
    small_keep_live();
    reg_write(REG_CAP_REJECT_LIMIT, 32'(SMALL_REJECT_LIMIT));

    read_log();
    clear_hooks();
    gap_cycle = 0;
    fork
      begin
        while (phase_now != PHASE_CAPTURE) @(posedge clk);
        gap_cycle = cycle;
        u_plant.gap(u_plant.period + 1, 64'd1 << 40);
      end
    join_none
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    disable fork;
    u_plant.gap(1, 0);
    info("gap", $sformatf("%0d %0d %0d", gap_cycle, job_end_cycle, result));
    if (gap_cycle == 0) fail("PHASE_CAPTURE never seen, ORx valid never dropped");

    // every repetition is rejected, under gap alone because an invalid pair's overrange flags are ignored
    expect_small_error(result, ERR_CAP_REJECTS, PHASE_CAPTURE, "gap");
    if (last_irq_status[IRQ_JOB_DONE]) fail("gap: JOB_DONE raised as well");
    if (phase_seen[PHASE_UPDATE]) fail("gap: an update pass ran");
    expect_rejects(0, SMALL_REJECT_LIMIT + 1, 0, 0, "gap");
    small_expect_live_kept("gap", 1'b0);
    finish($sformatf("ORx valid dropped %0d clocks into the job, ERR_CAP_REJECTS in PHASE_CAPTURE with %0d gap rejections, live set kept",
                     gap_cycle - job_start_cycle, SMALL_REJECT_LIMIT + 1), 1'b0);
  endtask
