`include "ozk_tb_corner_tasks.svh"

  // ORx one sample late for one repetition of the baseline, then one-sample
  // slips between baseline and verification and between two ILC iterations
  task automatic test_slip();
    localparam int REJECT_LIMIT = 3;
    err_e result;
    longint unsigned slip_cycle;
    int slip_iteration;
    bring_up(2048, 2, 1, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();

    // within a capture
    plan_repetition = '{1};
    plan_pair = '{0};
    plan_kind = '{EVENT_SLIP};
    run_baseline_capture(result);
    expect_idle_chain(SEL_BYPASS, "within");

    // live set for the slips between captures
    set_ilc(2, 1'b0, 0, $clog2(samples), 0.75);
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    commit_reference();
    reg_write(REG_CAP_REJECT_LIMIT, 32'(REJECT_LIMIT));

    // between baseline and verification
    keep_chain();
    clear_hooks();
    slip_cycle = 0;
    fork
      begin
        at_phase(PHASE_TRIAL, -1, slip_cycle);
        u_plant.slip(1);
      end
    join_none
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    disable fork;
    info("verify_slip", $sformatf("%0d %0d", slip_cycle, result));
    if (slip_cycle == 0) fail("PHASE_TRIAL never seen, no slip before the verification");
    else u_plant.slip(-1);
    expect_job_error(result, ERR_CAP_REJECTS, PHASE_VERIFY, "slip before verification");
    expect_rejects(0, 0, 0, REJECT_LIMIT + 1, "verify_slip");
    expect_chain_kept("verify_slip", 1'b1);

    // between ILC iterations 1 and 2
    keep_chain();
    clear_hooks();
    slip_cycle = 0;
    fork
      begin
        at_phase(PHASE_UPDATE, -1, slip_cycle);
        slip_iteration = iteration_now;
        u_plant.slip(1);
      end
    join_none
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    disable fork;
    info("iteration_slip", $sformatf("%0d %0d %0d %0d", slip_cycle, slip_iteration, result, iteration_now));
    if (slip_cycle == 0) fail("update pass of iteration 1 never seen, no slip between iterations");
    else u_plant.slip(-1);
    expect_job_error(result, ERR_CAP_REJECTS, PHASE_CAPTURE, "slip between iterations");
    expect_rejects(0, 0, 0, REJECT_LIMIT + 1, "iteration_slip");
    if (slip_cycle != 0 && iteration_now != slip_iteration + 1) begin
      fail($sformatf("slip between iterations: slipped in the update of iteration %0d, job ended in iteration %0d",
                     slip_iteration, iteration_now));
    end
    expect_chain_kept("iteration_slip", 1'b1);
    finish("baseline with one slipped repetition dumped, slips between captures checked", 1'b1);
  endtask
