  // test-plan cover points

  typedef enum int {
    LEARN_LINEAR,
    LEARN_GAIN,
    LEARN_FALLBACK,
    LEARN_HALVING,
    LEARN_DIVERGED
  } learning_e;

  typedef enum int {
    SWAP_STROBE,
    SWAP_TIMEOUT,
    SWAP_WITHDRAWN
  } swap_e;

  covergroup cg_job_end with function sample (job_e job, err_e result);
    cp_job: coverpoint job {
      bins ref_capture = {JOB_REF_CAPTURE};
      bins identify = {JOB_IDENTIFY};
      bins track = {JOB_TRACK};
      bins monitor = {JOB_MONITOR};
      bins verify = {JOB_VERIFY};
    }
    cp_end: coverpoint result {
      bins done = {ERR_NONE};
      bins aborted = {ERR_ABORTED};
      bins failed = {ERR_BUSY, ERR_REFUSED_WRITE, ERR_OWNED_STORE, ERR_NO_COMMITTED,
                     ERR_CAP_REJECTS, ERR_CAP_WATCHDOG, ERR_OUT_OF_WINDOW, ERR_DIVERGED,
                     ERR_PIVOT, ERR_CONDITION, ERR_NORM, ERR_NO_REF, ERR_NO_ALIGNMENT,
                     ERR_LOW_DRIVE};
    }
    job_end: cross cp_job, cp_end;
  endgroup

  // a rollback needs a candidate, so only the jobs that build or load one
  covergroup cg_rollback with function sample (job_e job);
    cp_job: coverpoint job {
      bins identify = {JOB_IDENTIFY};
      bins track = {JOB_TRACK};
      bins verify = {JOB_VERIFY};
    }
  endgroup

  covergroup cg_abort with function sample (phase_e phase);
    cp_phase: coverpoint phase {
      bins ref_capture = {PHASE_REF};
      bins settle = {PHASE_SETTLE};
      bins init = {PHASE_INIT};
      bins capture = {PHASE_CAPTURE};
      bins align = {PHASE_ALIGN};
      bins update = {PHASE_UPDATE};
      bins fit = {PHASE_FIT};
      // the bin fitter of the Small-cell build never shows PHASE_SOLVE
`ifndef OZK_TB_SMALL
      bins solver = {PHASE_SOLVE};
`endif
      bins lut = {PHASE_LUT};
      bins baseline = {PHASE_BASELINE};
      bins trial = {PHASE_TRIAL};
      bins verify = {PHASE_VERIFY};
      bins decide = {PHASE_DECIDE};
      bins restore = {PHASE_RESTORE};
    }
  endgroup

  // ERR_STROBE_TIMEOUT and ERR_LUT_SATURATED are counted, never logged
  covergroup cg_error with function sample (err_e code);
    cp_code: coverpoint code {
      bins busy = {ERR_BUSY};
      bins refused_write = {ERR_REFUSED_WRITE};
      bins owned_store = {ERR_OWNED_STORE};
      bins no_committed = {ERR_NO_COMMITTED};
      bins cap_rejects = {ERR_CAP_REJECTS};
      bins cap_watchdog = {ERR_CAP_WATCHDOG};
      bins out_of_window = {ERR_OUT_OF_WINDOW};
      bins diverged = {ERR_DIVERGED};
      bins pivot = {ERR_PIVOT};
      // only the solver raises these, and the Small-cell build has none
`ifndef OZK_TB_SMALL
      bins condition = {ERR_CONDITION};
      bins norm = {ERR_NORM};
`endif
      bins not_better = {ERR_NOT_BETTER};
      bins aborted = {ERR_ABORTED};
      bins no_ref = {ERR_NO_REF};
      bins no_alignment = {ERR_NO_ALIGNMENT};
      bins low_drive = {ERR_LOW_DRIVE};
    }
  endgroup

  covergroup cg_capture_size with function sample (logic [2:0] log2_l, logic [3:0] log2_n);
    cp_repetitions: coverpoint log2_l {
      bins l_1 = {0};
      bins l_2 = {1};
      bins l_4 = {2};
      bins l_8 = {3};
      bins l_16 = {4};
      bins l_32 = {5};
      bins l_64 = {6};
    }
    cp_samples: coverpoint log2_n {
      bins n_1024 = {10};
      bins n_2048 = {11};
      bins n_4096 = {12};
      bins n_8192 = {13};
    }
  endgroup

  covergroup cg_learning with function sample (learning_e event_kind);
    cp_event: coverpoint event_kind {
      bins linear_law = {LEARN_LINEAR};
      bins gain_law = {LEARN_GAIN};
      bins threshold_fallback = {LEARN_FALLBACK};
      bins step_halving = {LEARN_HALVING};
      bins divergence_abort = {LEARN_DIVERGED};
    }
  endgroup

  covergroup cg_swap with function sample (swap_e event_kind);
    cp_event: coverpoint event_kind {
      bins strobe = {SWAP_STROBE};
      bins timeout = {SWAP_TIMEOUT};
      bins withdrawn = {SWAP_WITHDRAWN};
    }
  endgroup

  covergroup cg_reject with function sample (reject_e reason);
    cp_reason: coverpoint reason {
      bins overrange = {REJECT_OVERRANGE};
      bins gap = {REJECT_GAP};
      bins blanking = {REJECT_BLANKING};
      bins slip = {REJECT_SLIP};
    }
  endgroup

  covergroup cg_limiter with function sample (bit playback);
    cp_source: coverpoint playback {
      bins traffic = {1'b0};
      bins playback = {1'b1};
    }
  endgroup

  covergroup cg_branch with function sample (logic [TAP_W-1:0] delay, logic [TAP_W-1:0] lag);
    cp_delay: coverpoint delay {
      bins zero = {0};
      bins most = {MAX_TAP};
    }
    cp_lag: coverpoint lag {
      bins zero = {0};
      bins most = {MAX_TAP};
    }
  endgroup

  cg_job_end cov_job_end = new;
  cg_rollback cov_rollback = new;
  cg_abort cov_abort = new;
  cg_error cov_error = new;
  cg_capture_size cov_capture_size = new;
  cg_learning cov_learning = new;
  cg_swap cov_swap = new;
  cg_reject cov_reject = new;
  cg_limiter cov_limiter = new;
  cg_branch cov_branch = new;

  // bus monitor
  // ILC_CTRL is shadowed from the writes, so that an IDENTIFY is sampled
  // with the sizes it latched at its start.
  localparam logic [31:0] ILC_CTRL_RESET = 32'h0000_D408;

  logic [31:0] cover_ilc_ctrl;
  logic [31:0] cover_status;
  bit apb_done;

  assign apb_done = psel && penable && pready;

  always @(posedge clk) begin
    if (!rst_n) begin
      cover_ilc_ctrl <= ILC_CTRL_RESET;
      cover_status   <= '0;
    end else if (apb_done && !pslverr && pwrite) begin
      if (paddr == REG_ILC_CTRL) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (pstrb[lane]) cover_ilc_ctrl[8*lane+:8] <= pwdata[8*lane+:8];
        end
      end

      if (paddr == REG_JOB_CMD && pstrb[0]) begin
        if (job_e'(pwdata[2:0]) == JOB_ABORT && cover_status[0]) begin
          cov_abort.sample(phase_e'(cover_status[15:12]));
        end
        if (job_e'(pwdata[2:0]) == JOB_IDENTIFY) begin
          cov_capture_size.sample(cover_ilc_ctrl[10:8], cover_ilc_ctrl[15:12]);
          cov_learning.sample(cover_ilc_ctrl[4] ? LEARN_GAIN : LEARN_LINEAR);
        end
      end

      if (paddr[15:8] >= REG_CHAIN_BASE[15:8] && paddr[15:8] < REG_CHAIN_BASE[15:8] + 8'(CHAINS) &&
          paddr[7:0] >= CH_BRANCH_CFG && paddr[7:0] < CH_BRANCH_CFG + 8'(4 * BRANCHES) &&
          pstrb[0] && pstrb[1]) begin
        cov_branch.sample(pwdata[TAP_W-1:0], pwdata[8+:TAP_W]);
      end
    end else if (apb_done && !pslverr) begin
      if (paddr == REG_JOB_STATUS) begin
        cover_status <= prdata;
        if (!prdata[0] && job_e'(prdata[6:4]) != JOB_NONE) begin
          cov_job_end.sample(job_e'(prdata[6:4]), err_e'(prdata[20:16]));
          if (err_e'(prdata[20:16]) != ERR_NONE) cov_error.sample(err_e'(prdata[20:16]));
          if (err_e'(prdata[20:16]) == ERR_NOT_BETTER) cov_rollback.sample(job_e'(prdata[6:4]));
          if (job_e'(prdata[6:4]) == JOB_IDENTIFY && err_e'(prdata[20:16]) == ERR_DIVERGED) begin
            cov_learning.sample(LEARN_DIVERGED);
          end
        end
      end

      if (paddr == REG_LOG_DATA && prdata[31]) cov_error.sample(err_e'(prdata[4:0]));

      if (paddr == REG_CAP_REJECTS) begin
        for (int reason = 0; reason < REJECT_REASONS; reason++) begin
          if (prdata[8*reason+:8] != '0) cov_reject.sample(reject_e'(reason));
        end
      end
    end
  end

  // events inside the block
  // No port or register shows these, so they are taken from the block's
  // own signals: the law that the ILC engine applies to each sample, its
  // halving count, and the selection handshake of each actuator.
  logic [ILC_HALVING_W-1:0] cover_halvings;

  always @(posedge clk) begin
    cover_halvings <= u_dut.u_dpd.halvings;
    if (rst_n) begin
      if (u_dut.u_dpd.u_ilc.u_pass.u_law.i_gain_law &&
          ((u_dut.u_dpd.u_ilc.u_pass.u_law.g_lane[0].valid_3 &&
            u_dut.u_dpd.u_ilc.u_pass.u_law.g_lane[0].low) ||
           (u_dut.u_dpd.u_ilc.u_pass.u_law.g_lane[1].valid_3 &&
            u_dut.u_dpd.u_ilc.u_pass.u_law.g_lane[1].low))) begin
        cov_learning.sample(LEARN_FALLBACK);
      end
      if (u_dut.u_dpd.halvings > cover_halvings) cov_learning.sample(LEARN_HALVING);

      for (int c = 0; c < CHAINS; c++) begin
        if (u_dut.u_dpd.ack[c]) cov_swap.sample(u_dut.u_dpd.timeout_hit[c] ? SWAP_TIMEOUT : SWAP_STROBE);
        if (u_dut.u_dpd.arm[c] && u_dut.u_dpd.armed[c] &&
            u_dut.u_dpd.arm_sel[c] == u_dut.u_dpd.live_sel[c]) begin
          cov_swap.sample(SWAP_WITHDRAWN);
        end
      end
    end
  end

  // The limiter compares a pair with the limit about 22 clocks after the
  // pair entered the actuator, so the source is taken from that far back.
  localparam int LIMITER_COMPARE_DELAY = ACT_LATENCY - LIMITER_LATENCY + 2;

  for (genvar c = 0; c < CHAINS; c++) begin : g_limiter_cover
    bit source_history[LIMITER_COMPARE_DELAY];

    always @(posedge clk) begin
      for (int stage = LIMITER_COMPARE_DELAY - 1; stage > 0; stage--) begin
        source_history[stage] <= source_history[stage-1];
      end
      source_history[0] <= u_dut.u_dpd.src_play[c];
      if (rst_n && u_dut.u_dpd.g_chain[c].u_actuator.u_peak_limiter.valid_r[2] &&
          (u_dut.u_dpd.g_chain[c].u_actuator.u_peak_limiter.over2_r[0] ||
           u_dut.u_dpd.g_chain[c].u_actuator.u_peak_limiter.over2_r[1])) begin
        cov_limiter.sample(source_history[LIMITER_COMPARE_DELAY-1]);
      end
    end
  end
