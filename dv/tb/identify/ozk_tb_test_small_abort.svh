  // ABORT of an IDENTIFY while its fit inverts the slope table, then a TRACK

  // slope writes of one fit, segments then slopes
  localparam int FIT_SLOPE_WRITES = 2 * LUT_NODES;
  localparam int ABORT_AFTER_WRITES = LUT_NODES + 16;

  task automatic test_small_abort();
    err_e result;
    int identified[LUT_NODES];
    int kept[LUT_NODES];
    int writes;
    int writes_at_abort;
    longint unsigned deadline;

    small_identify_sequence();
    read_slope_table(chain, 0, "slope_identify.txt", identified);

    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    writes = 0;
    writes_at_abort = -1;
    deadline = cycle + 500000;
    while (writes < ABORT_AFTER_WRITES && !irq && cycle < deadline) begin
      @(posedge clk);
      if (u_dut.u_dpd.g_bin_fit.u_bin_fit.o_slope_we) writes++;
    end
    if (writes < ABORT_AFTER_WRITES) fail($sformatf("IDENTIFY made only %0d slope writes", writes));
    reg_write(REG_JOB_CMD, 32'(JOB_ABORT));
    while (writes_at_abort < 0 && cycle < deadline) begin
      if (u_dut.u_dpd.g_bin_fit.u_bin_fit.i_abort) writes_at_abort = writes;
      @(posedge clk);
      if (u_dut.u_dpd.g_bin_fit.u_bin_fit.o_slope_we) writes++;
    end
    info("abort_writes", $sformatf("%0d", writes_at_abort));
    if (writes_at_abort <= LUT_NODES || writes_at_abort >= FIT_SLOPE_WRITES) begin
      fail($sformatf("ABORT reached the bin fitter after %0d of %0d slope writes", writes_at_abort,
                     FIT_SLOPE_WRITES));
    end
    wait_job(200000, 1'b1, result);
    info("abort_result", $sformatf("%0d", result));
    if (result != ERR_ABORTED) fail($sformatf("aborted IDENTIFY ended with code %0d", result));
    expect_idle_chain(SEL_BANK0, "abort");
    read_log();

    // live set and table kept, the half-written table is invalid
    expect_slope_valid(chain, 0, 1'b1, "after ABORT");
    expect_slope_valid(chain, 1, 1'b0, "after ABORT");
    read_slope_table(chain, 0, "slope_kept.txt", kept);
    foreach (kept[n]) begin
      if (kept[n] != identified[n]) begin
        fail($sformatf("live slope node %0d reads %0d after ABORT, %0d before", n, kept[n],
                       identified[n]));
      end
    end
    run_traffic(2 * samples, "abort_traffic");

    small_track_sequence(1, 1'b0);
    tracing = 1'b0;
    finish($sformatf("ABORT after %0d of %0d slope writes, live table kept, then TRACK",
                     writes_at_abort, FIT_SLOPE_WRITES), 1'b1);
  endtask
