`include "ozk_tb_review_tasks.svh"

  // Polls a running job and checks the held enable or disable in every
  // CH_STATUS read that still shows the job owning the chain. A selection in
  // forbid is an error while the job runs.
  int hold_reads;
  int hold_forbidden;
  int hold_lost;

  task automatic watch_held_job(input logic [31:0] value, input sel_e forbid, input int limit,
                                output err_e result);
    logic [31:0] status;
    logic [31:0] control;
    longint unsigned deadline;
    bit written;
    hold_reads = 0;
    hold_forbidden = 0;
    hold_lost = 0;
    written = 1'b0;
    deadline = cycle + limit;
    forever begin
      if (irq) break;
      if (cycle >= deadline) begin
        fail($sformatf("job not finished within %0d clocks, phase %0d", limit, phase_now));
        break;
      end
      poll_status();
      if (!written && phase_now != PHASE_IDLE) begin
        reg_write(chain_reg(chain, CH_CTRL), value);
        written = 1'b1;
        info("hold_write", $sformatf("%0d %0d %0d", u_apb.last_done, value, phase_now));
        reg_read(chain_reg(chain, CH_CTRL), control);
        if (control[0] != value[0]) fail($sformatf("CH_CTRL.DPD_EN reads %0d after writing %0d", control[0], value[0]));
      end
      chain_status(status);
      if (written && status[21]) begin
        hold_reads++;
        if (!status[19] || status[20] != value[0]) hold_lost++;
        if (sel_e'(status[3:2]) == forbid || sel_e'(status[1:0]) == forbid) begin
          hold_forbidden++;
          if (hold_forbidden <= 3) begin
            fail($sformatf("selection %0d, live %0d in phase %0d while the job owns the chain", status[3:2],
                           status[1:0], phase_now));
          end
        end
      end
    end
    if (!written) fail("the job ended before the enable or disable was written");
    if (hold_lost != 0) fail($sformatf("%0d of %0d status reads in the job show no held %0s", hold_lost, hold_reads,
                                       value[0] ? "enable" : "disable"));
    if (hold_forbidden != 0) fail($sformatf("%0d of %0d status reads in the job show the selection %0d", hold_forbidden,
                                            hold_reads, forbid));
    wait_job(1000, 1'b0, result);
  endtask

  task automatic test_enable_hold();
    err_e result;
    logic [31:0] status;
    logic [31:0] control;
    logic [31:0] live_err;
    logic [31:0] live_ref;
    real bypass_db;
    real set_db;
    real track_live_db;
    real identify_live_db;
    int equal;
    int compared;
    int target_bank;
    int shadow;
    string figures;
    bring_up(2048, 0, 4, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    tracing = 1'b0;
    commit_first_set("identify", bypass_db, set_db);

    // disable written in a TRACK
    read_log();
    chain_status(status);
    clear_hooks();
    start_job(JOB_TRACK, chain);
    watch_held_job(32'h0, SEL_BYPASS, 200000, result);
    read_log();
    reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), live_err);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), live_ref);
    track_live_db = nmse_db(live_err, live_ref);
    info("track", $sformatf("%0d %.2f %0d %0d", result, track_live_db, hold_reads, hold_forbidden));
    if (result != ERR_NONE && result != ERR_NOT_BETTER) fail($sformatf("TRACK ended with code %0d", result));

    // The TRACK baseline scores the live set through the ORx, so it must sit
    // well below the bypass score of the first IDENTIFY.
    if (track_live_db > bypass_db - 6.0) begin
      fail($sformatf("TRACK live NMSE %.2f dB, bypass scored %.2f dB and the set %.2f dB", track_live_db, bypass_db,
                     set_db));
    end
    wait_selection_settled(20000, status);
    reg_read(chain_reg(chain, CH_CTRL), control);
    if (sel_e'(status[1:0]) != SEL_BYPASS) fail($sformatf("held disable not applied, CH_STATUS.LIVE %0d", status[1:0]));
    if (control[0]) fail("CH_CTRL.DPD_EN reads 1 after the held disable");
    count_bypass_pairs(2048, equal, compared);
    if (equal != compared) fail($sformatf("%0d of %0d traffic pairs after the disable are not bypass", compared - equal,
                                         compared));
    figures = $sformatf("TRACK code %0d, live NMSE %.1f dB (bypass %.1f, set %.1f), %0d held reads; bypass after it %0d of %0d",
                        result, track_live_db, bypass_db, set_db, hold_reads, equal, compared);

    // enable written in an IDENTIFY from bypass
    chain_status(status);
    shadow = int'(status[14]);
    target_bank = 1 - shadow;
    if (bank_state_e'(status[4+2*target_bank+:2]) != BANK_COMMITTED) fail("the most recently committed bank is not committed");
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    watch_held_job(32'h1, sel_e'(target_bank + 1), 300000, result);
    read_log();
    reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), live_err);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), live_ref);
    identify_live_db = nmse_db(live_err, live_ref);
    info("identify", $sformatf("%0d %.2f %0d %0d", result, identify_live_db, hold_reads, hold_forbidden));
    if (result != ERR_NONE && result != ERR_NOT_BETTER) fail($sformatf("IDENTIFY ended with code %0d", result));

    // With DPD disabled at the start the baseline must score bypass, as the
    // first IDENTIFY did on the same yd, L, PA and SNR.
    if (identify_live_db < bypass_db - 1.0 || identify_live_db > bypass_db + 1.0) begin
      fail($sformatf("IDENTIFY baseline %.2f dB, bypass scored %.2f dB before", identify_live_db, bypass_db));
    end
    wait_selection_settled(20000, status);
    reg_read(chain_reg(chain, CH_CTRL), control);
    if (!control[0]) fail("CH_CTRL.DPD_EN reads 0 after the held enable");
    if (result == ERR_NONE && sel_e'(status[1:0]) != sel_e'(shadow + 1)) begin
      fail($sformatf("after a commit and a held enable the live selection is %0d, expected the new bank %0d",
                     status[1:0], shadow + 1));
    end
    if (result == ERR_NOT_BETTER && sel_e'(status[1:0]) != sel_e'(target_bank + 1)) begin
      fail($sformatf("after a rollback and a held enable the live selection is %0d, expected bank %0d",
                     status[1:0], target_bank + 1));
    end
    if (log_has(ERR_NO_COMMITTED)) fail("held enable logged ERR_NO_COMMITTED");
    count_bypass_pairs(2048, equal, compared);
    if (equal > compared / 20) fail($sformatf("%0d of %0d traffic pairs after the enable are bypass", equal, compared));
    finish({figures, $sformatf("; IDENTIFY code %0d, baseline %.1f dB, %0d held reads, live %0d, %0d of %0d pairs bypass",
                               result, identify_live_db, hold_reads, status[1:0], equal, compared)});
  endtask
