`include "ozk_tb_corner_tasks.svh"

  // FP32 limits
  localparam logic [31:0] NORM_LIMIT_TINY = 32'h2EDB_E6FF;
  localparam logic [31:0] NORM_LIMIT_HUGE = 32'h7149_F2CA;

  // Error rows that need an identification: ORx valid gaps over the reject
  // limit, a coefficient norm over its limit, and saturated LUT values.
  task automatic test_job_errors();
    localparam int REJECT_LIMIT = 3;
    err_e result;
    logic [31:0] status;
    logic [31:0] count;
    logic [31:0] saturated;
    logic [31:0] cand_err;
    logic [31:0] cand_ref;
    longint unsigned gap_cycle;
    int new_bank;

    bring_up(2048, 0, 2, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    commit_reference();
    set_ilc(1, 1'b0, 1, $clog2(samples), 0.75);
    reg_write(REG_CAP_REJECT_LIMIT, 32'(REJECT_LIMIT));

    // valid gaps in every repetition from the baseline on
    keep_chain();
    clear_hooks();
    gap_cycle = 0;
    fork
      begin
        at_phase(PHASE_BASELINE, -1, gap_cycle);
        u_plant.gap_percent = 1;
      end
    join_none
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    disable fork;
    u_plant.gap_percent = 0;
    if (gap_cycle == 0) fail("PHASE_BASELINE never seen, no valid gaps");
    expect_job_error(result, ERR_CAP_REJECTS, PHASE_BASELINE, "valid gaps");
    // the plant drives random overrange bits on invalid pairs, which the interface ignores
    expect_rejects(0, REJECT_LIMIT + 1, 0, 0, "gaps");
    expect_chain_kept("gaps", 1'b1);

    // coefficient norm over its limit
    keep_chain();
    clear_hooks();
    reg_write(REG_SOLVER_NORM_LIMIT, NORM_LIMIT_TINY);
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    expect_job_error(result, ERR_NORM, PHASE_SOLVE, "norm");
    expect_chain_kept("norm", 1'b1);

    // An initial gain of almost 8 with a zero step makes u* the clipped 8 yd,
    // so the fitted LUT needs values near 8 and saturates at the Q3.13 limit.
    // The PA input and the chain output are held to half scale to keep the
    // ORx in range.
    keep_chain();
    clear_hooks();
    reg_write(REG_SOLVER_NORM_LIMIT, NORM_LIMIT_HUGE);
    reg_write(REG_ILC_INIT_GAIN, 32'h0000_FFFF);
    reg_write(REG_ILC_PA_MAX, 32'h0000_4000);
    reg_write(chain_reg(chain, CH_PEAK_LIMIT), 32'h0000_4000);
    reg_write(chain_reg(chain, CH_ALIGN_STEP), 32'h0);
    reg_write(chain_reg(chain, CH_LUT_SAT_COUNT), 32'h0);
    reg_write(REG_MARGIN, 32'h0);
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    read_log();
    reg_read(chain_reg(chain, CH_LUT_SAT_COUNT), count);
    reg_read(chain_reg(chain, CH_NMSE_CAND_ERR), cand_err);
    reg_read(chain_reg(chain, CH_NMSE_CAND_REF), cand_ref);
    chain_status(status);
    info("saturation", $sformatf("%0d %0d %h %h %h", result, count, cand_err, cand_ref, status));
    $display("note: saturated build ended with code %0d, IRQ_STATUS 0x%h, %0d log entries",
             result, last_irq_status, log_entries.size());
    foreach (log_entries[n]) begin
      $display("note: saturated build logged code %0d chain %0d phase %0d", log_entries[n].code,
               log_entries[n].chain, log_entries[n].phase);
    end
    saturated = count;
    if (count == 0) fail("CH_LUT_SAT_COUNT reads zero after a build of values near 8");
    if (!phase_seen[PHASE_VERIFY]) fail("the saturated set was not verified");
    if (fp32_value(cand_ref) <= 0.0) fail("no candidate norms after the saturated build");
    new_bank = 1 - kept_bank;
    if (status[1:0] != 2'(new_bank + 1) || bank_state_e'(status[4+2*new_bank+:2]) != BANK_COMMITTED) begin
      fail($sformatf("saturated set not committed with a zero margin, CH_STATUS 0x%08h", status));
    end
    if (status[13:12] != TRIAL_IDLE || status[21]) fail("chain not back in traffic after the saturated set");
    reg_write(chain_reg(chain, CH_LUT_SAT_COUNT), 32'h0);
    reg_read(chain_reg(chain, CH_LUT_SAT_COUNT), count);
    if (count != 0) fail($sformatf("CH_LUT_SAT_COUNT reads %0d after a write", count));

    finish($sformatf("gaps: ERR_CAP_REJECTS with 0 overrange and %0d gap rejections; norm: ERR_NORM; saturation: %0d LUT values counted",
                     REJECT_LIMIT + 1, saturated), 1'b0);
  endtask
