`include "ozk_tb_corner_tasks.svh"

  // unity set through the LUT window into the shadow bank
  task automatic load_unity_set();
    logic [31:0] status;
    int refused_writes;
    int shadow;
    chain_status(status);
    shadow = int'(status[14]);
    refused_writes = u_apb.errors;
    for (int k = 0; k < BRANCHES; k++) begin
      for (int node = 0; node < LUT_NODES; node++) begin
        reg_write(WIN_LUT_BASE + 16'(chain * 'h1000 + k * 'h100 + node * 4), k == 0 ? 32'h2000_0000 : 32'h0);
      end
    end
    if (u_apb.errors != refused_writes) fail("LUT window writes into the shadow bank were refused");
    chain_status(status);
    if (owner_e'(status[8+2*shadow+:2]) != OWNER_APB) fail("shadow bank not owned by APB after the load");
  endtask

  // VERIFY rolled back and aborted, then an IDENTIFY at N = 4,096 that
  // the condition limit stops in PHASE_SOLVE
  task automatic test_verify_limits();
    err_e result;
    logic [31:0] status;
    bring_up(2048, 0, 2, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    commit_reference();
    tracing = 1'b0;

    // no candidate can beat the live set by a margin of 0xFFFF
    reg_write(REG_MARGIN, 32'hFFFF);
    load_unity_set();
    read_log();
    clear_hooks();
    start_job(JOB_VERIFY, chain);
    wait_job(100000, 1'b1, result);
    info("verify_result", $sformatf("%0d", result));
    expect_job_error(result, ERR_NOT_BETTER, PHASE_DECIDE, "verify");
    expect_idle_chain(SEL_BANK0, "verify");
    chain_status(status);
    if (bank_state_e'(status[5:4]) != BANK_COMMITTED) fail("verify: bank 0 no longer committed");

    // ABORT in the baseline of a VERIFY
    load_unity_set();
    read_log();
    clear_hooks();
    abort_phase = PHASE_BASELINE;
    start_job(JOB_VERIFY, chain);
    wait_job(100000, 1'b1, result);
    info("verify_abort_result", $sformatf("%0d", result));
    if (abort_phase >= 0) fail("verify: PHASE_BASELINE never seen, no ABORT written");
    expect_job_error(result, ERR_ABORTED, PHASE_BASELINE, "verify abort");
    expect_idle_chain(SEL_BANK0, "verify abort");


    // The estimate is (max pivot / min pivot)^2, which is 1.0 only when
    // every pivot is equal, so a limit of 1.0 must stop any real fit.
    // drop what the aborted VERIFY left in the shadow bank, keeping DPD on bank 0
    reg_write(chain_reg(chain, CH_CTRL), 32'h3);
    reg_write(REG_SOLVER_COND_LIMIT, 32'h3F80_0000);
    set_ilc(2, 1'b0, 0, 12, 0.75);
    read_log();
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info("condition_result", $sformatf("%0d", result));
    expect_job_error(result, ERR_CONDITION, PHASE_SOLVE, "condition at N = 4096");
    expect_idle_chain(SEL_BANK0, "condition at N = 4096");
    finish($sformatf("VERIFY rolled back, VERIFY aborted in PHASE_BASELINE, IDENTIFY at N = 4096 code %0d",
                     result), 1'b0);
  endtask
