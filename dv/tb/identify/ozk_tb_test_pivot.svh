`include "ozk_tb_corner_tasks.svh"
`include "ozk_tb_review_tasks.svh"

  // IDENTIFY on valid all-zero traffic with no loading. Every enabled
  // column of the basis is zero, so the first pivot is zero.
  task automatic test_pivot();
    err_e result;
    logic [31:0] word;
    bring_up(2048, 0, 2, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    tracing = 1'b0;
    commit_reference();
    keep_chain();

    // the ORx then holds noise alone, which the blanking check must not reject
    set_ilc(1, 1'b0, 0, $clog2(samples), 0.75);
    reg_write(REG_SOLVER_LOADING, 32'h0);
    reg_write(REG_CAP_BLANK_THRESHOLD, 32'h0);
    reg_read(REG_SOLVER_LOADING, word);
    if (word != 32'h0) fail($sformatf("SOLVER_LOADING reads %h", word));
    scale_traffic(0.0);
    repeat (1024) @(posedge clk);

    read_log();
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info("pivot_result", $sformatf("%0d %0d", result, last_job_clocks));
    expect_job_error(result, ERR_PIVOT, PHASE_SOLVE, "zero basis");
    if (!phase_seen[PHASE_BASELINE]) fail("zero basis: PHASE_BASELINE never seen");
    if (phase_seen[PHASE_TRIAL] || phase_seen[PHASE_VERIFY]) fail("zero basis: the candidate went to a trial");
    scale_traffic(1.0);
    expect_chain_kept("zero basis", 1'b1);
    finish($sformatf("IDENTIFY on zero traffic with SOLVER_LOADING 0: code %0d in %0d clocks, live set kept",
                     result, last_job_clocks), 1'b0);
  endtask
