`include "ozk_tb_corner_tasks.svh"

  // Transmit blanking in the first ILC capture, then a PA trip in the
  // baseline capture. Either leaves only noise at the ORx.
  task automatic test_blanking();
    localparam int REJECT_LIMIT = 3;
    err_e result;
    longint unsigned blank_cycle;
    longint unsigned clocks;
    int stride;
    bring_up(2048, 0, 2, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    commit_reference();
    set_ilc(2, 1'b0, 1, $clog2(samples), 0.75);
    reg_write(REG_CAP_REJECT_LIMIT, 32'(REJECT_LIMIT));
    stride = samples / 2 + REPETITION_GAP;

    // blanked from the start of the first capture
    keep_chain();
    clear_hooks();
    blank_cycle = 0;
    u_plant.orx.blank_gain = 0.0;
    fork
      begin
        at_phase(PHASE_CAPTURE, -1, blank_cycle);
        u_plant.blank(1'b1);
      end
    join_none
    start_job(JOB_IDENTIFY, chain);
    wait_job(200000, 1'b1, result);
    disable fork;
    u_plant.blank(1'b0);
    clocks = job_end_cycle - blank_cycle;
    info("blanking", $sformatf("%0d %0d %0d", blank_cycle, job_end_cycle, result));
    if (blank_cycle == 0) fail("PHASE_CAPTURE never seen, nothing blanked");
    expect_job_error(result, ERR_CAP_REJECTS, PHASE_CAPTURE, "blanking");
    expect_rejects(0, 0, REJECT_LIMIT + 1, 0, "blanking");

    // The limit is exceeded by the decision of rejected repetition limit + 1,
    // which cannot come before that many strides from the blanking, and must
    // come within one more stride, the settle count and one playback period
    // for the flip back.
    if (clocks < longint'(REJECT_LIMIT * stride + samples / 2)) begin
      fail($sformatf("blanking: job ended %0d clocks after the blanking, before %0d rejected repetitions",
                     clocks, REJECT_LIMIT + 1));
    end
    if (clocks > longint'((REJECT_LIMIT + 1) * stride + 256 + samples / 2 + 512)) begin
      fail($sformatf("blanking: job ended %0d clocks after the blanking", clocks));
    end
    expect_chain_kept("blanking");

    // PA trip, output 40 dB down, from the start of the baseline
    keep_chain();
    clear_hooks();
    blank_cycle = 0;
    u_plant.orx.blank_gain = 0.01;
    fork
      begin
        at_phase(PHASE_BASELINE, -1, blank_cycle);
        u_plant.blank(1'b1);
      end
    join_none
    start_job(JOB_IDENTIFY, chain);
    wait_job(200000, 1'b1, result);
    disable fork;
    u_plant.blank(1'b0);
    info("trip", $sformatf("%0d %0d %0d", blank_cycle, job_end_cycle, result));
    if (blank_cycle == 0) fail("PHASE_BASELINE never seen, no PA trip");
    expect_job_error(result, ERR_CAP_REJECTS, PHASE_BASELINE, "PA trip");
    expect_rejects(0, 0, REJECT_LIMIT + 1, 0, "trip");
    expect_chain_kept("trip", 1'b1);
    finish($sformatf("blanking: code %0d after %0d clocks; PA trip: code %0d", ERR_CAP_REJECTS, clocks,
                     result), 1'b0);
  endtask
