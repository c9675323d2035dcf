module ozk_seq_trial_ctrl
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_stop,
    input logic i_pooled,
    output logic o_busy,
    output logic o_done,
    output logic o_commit,
    output logic o_fail,
    output err_e o_err,
    output phase_e o_phase,
    output logic o_verified,
    output logic o_low_drive,
    input logic [2:0] i_log2_l,

    // shadow bank and trial state of the job's chain
    input logic i_shadow_open,
    input logic i_writing,
    input logic i_running,
    input logic i_live_restored,
    output bank_op_e o_bank_op,
    input logic i_bank_op_done,
    input logic i_bank_op_ok,

    output logic o_cap_start,
    output logic o_single,
    input  logic i_cap_busy,
    input  logic i_cap_done,
    input  logic i_cap_fail,
    input  err_e i_cap_err,

    output logic o_pass_start,
    input  logic i_pass_busy,
    input  logic i_pass_done,
    input  logic i_pass_fail,
    input  err_e i_pass_err,

    output logic o_decide_start,
    input  logic i_decide_done,
    input  logic i_decide_pass,

    // scoring datapath
    output trial_state_e o_state,
    output logic o_stopping,
    output logic o_pooled,
    output logic [TRIAL_SEG_W-1:0] o_seg,
    output logic o_cand_on,
    output logic o_want_cand,
    output logic o_add_valid,
    input logic i_sum_ready,
    input logic i_product_valid,
    input logic i_peak_ok
);

  localparam int SEGMENTS = TRIAL_SEGMENTS;
  localparam int SEG_W = TRIAL_SEG_W;

  trial_state_e state_r, state_nxt;
  logic stop_r, stop_nxt;
  logic pooled_r;
  logic verified_r, verified_nxt;
  logic commit_r, commit_nxt;
  logic low_drive_r, low_drive_nxt;
  logic done_r, done_nxt;
  logic fail_r, fail_nxt;
  err_e err_r, err_nxt;
  logic [SEG_W-1:0] seg_r, seg_nxt;
  logic cand_on_r, cand_on_nxt;
  logic want_cand;
  logic op_pending;
  logic add_valid;
  logic sum_ready;
  logic product_valid;
  logic peak_ok_r;

  assign sum_ready = i_sum_ready;
  assign product_valid = i_product_valid;
  assign peak_ok_r = i_peak_ok;

  assign op_pending = state_r == TR_ARM_WAIT || state_r == TR_BACK_WAIT || state_r == TR_COMMIT_RUN;

  // segments 0, 3, 4 and 7 score the candidate, 1, 2, 5 and 6 the live set
  assign want_cand = !pooled_r || seg_r[0] == seg_r[1];

  always_comb begin
    state_nxt = state_r;
    stop_nxt = stop_r || (i_stop && state_r != TR_IDLE);
    verified_nxt = verified_r;
    commit_nxt = commit_r;
    low_drive_nxt = low_drive_r;
    done_nxt = 1'b0;
    fail_nxt = 1'b0;
    err_nxt = err_r;
    seg_nxt = seg_r;
    cand_on_nxt = cand_on_r;
    o_bank_op = BANK_OP_NONE;
    o_cap_start = 1'b0;
    o_pass_start = 1'b0;
    o_decide_start = 1'b0;
    add_valid = 1'b0;

    case (state_r)
      TR_IDLE: begin
        stop_nxt = 1'b0;
        if (i_start) begin
          verified_nxt = 1'b0;
          commit_nxt = 1'b0;
          low_drive_nxt = 1'b0;
          seg_nxt = '0;
          cand_on_nxt = 1'b0;
          state_nxt = TR_NEXT;
        end
      end

      TR_NEXT: begin
        if (want_cand && !cand_on_r) state_nxt = TR_ARM;
        else if (!want_cand && cand_on_r) state_nxt = TR_BACK;
        else state_nxt = TR_CAP;
      end

      // never arm while the LUT generator or the solver can still write
      TR_ARM: begin
        if (i_shadow_open && !i_writing) begin
          o_bank_op = BANK_OP_TRIAL;
          state_nxt = TR_ARM_WAIT;
        end
      end

      TR_ARM_WAIT: begin
        if (i_bank_op_done) begin
          if (i_bank_op_ok) begin
            state_nxt = TR_RUN;
          end else begin
            fail_nxt  = 1'b1;
            err_nxt   = ERR_REFUSED_WRITE;
            state_nxt = TR_IDLE;
          end
        end
      end

      // the flip lands at a frame strobe, or after the strobe timeout
      TR_RUN: begin
        if (i_running) begin
          cand_on_nxt = 1'b1;
          state_nxt   = TR_CAP;
        end
      end

      // back to the live set for its segment, without a log entry
      TR_BACK: begin
        o_bank_op = BANK_OP_ABORT;
        state_nxt = TR_BACK_WAIT;
      end

      TR_BACK_WAIT: begin
        if (i_bank_op_done) begin
          cand_on_nxt = 1'b0;
          state_nxt   = TR_BACK_RUN;
        end
      end

      TR_BACK_RUN: begin
        if (i_live_restored) state_nxt = TR_CAP;
      end

      TR_CAP: begin
        if (!i_cap_busy) begin
          o_cap_start = 1'b1;
          state_nxt   = TR_CAP_RUN;
        end
      end

      TR_CAP_RUN: begin
        if (i_cap_fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_cap_err;
          state_nxt = TR_IDLE;
        end else if (i_cap_done) begin
          if (cand_on_r) verified_nxt = 1'b1;
          state_nxt = TR_NMSE;
        end
      end

      TR_NMSE: begin
        if (!i_pass_busy) begin
          o_pass_start = 1'b1;
          state_nxt = TR_NMSE_RUN;
        end
      end

      TR_NMSE_RUN: begin
        if (i_pass_fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_pass_err;
          state_nxt = TR_IDLE;
        end else if (i_pass_done) begin
          if (pooled_r) begin
            state_nxt = TR_POOL;
          end else if (seg_r != '0) begin
            state_nxt = TR_NOISE;
          end else if (i_log2_l != '0) begin
            seg_nxt   = SEG_W'(1);
            state_nxt = TR_CAP;
          end else begin
            state_nxt = TR_DECIDE;
          end
        end
      end

      // pooled norms of the set just scored
      TR_POOL: begin
        add_valid = 1'b1;
        state_nxt = TR_POOL_RUN;
      end

      TR_POOL_RUN: begin
        if (sum_ready) begin
          seg_nxt   = seg_r + 1'b1;
          state_nxt = seg_r == SEG_W'(SEGMENTS - 1) ? TR_CORRECT : TR_NEXT;
        end
      end

      // noise energy from the single repetition against the average of L
      TR_NOISE: begin
        add_valid = 1'b1;
        state_nxt = TR_NOISE_ADD;
      end

      TR_NOISE_ADD: begin
        if (sum_ready) state_nxt = TR_NOISE_MUL;
      end

      TR_NOISE_MUL: begin
        if (product_valid) state_nxt = TR_DECIDE;
      end

      // noise removed from both pools, its uncertainty added to the candidate
      TR_CORRECT: begin
        add_valid = 1'b1;
        state_nxt = TR_CORRECT_RUN;
      end

      TR_CORRECT_RUN: begin
        if (sum_ready) state_nxt = TR_REPORT_LIVE;
      end

      TR_REPORT_LIVE: state_nxt = TR_REPORT_CAND;

      TR_REPORT_CAND: state_nxt = TR_DECIDE;

      TR_DECIDE: begin
        o_decide_start = 1'b1;
        state_nxt = TR_DECIDE_RUN;
      end

      TR_DECIDE_RUN: begin
        if (i_decide_done) begin
          commit_nxt = i_decide_pass && peak_ok_r;
          low_drive_nxt = i_decide_pass && !peak_ok_r;
          state_nxt = TR_COMMIT;
        end
      end

      // The bank manager logs a rollback itself. A low-drive rollback is sent as
      // ABORT, which rolls back without a log entry, and the sequencer logs it.
      TR_COMMIT: begin
        if (commit_r) o_bank_op = BANK_OP_COMMIT;
        else if (low_drive_r) o_bank_op = BANK_OP_ABORT;
        else o_bank_op = BANK_OP_ROLLBACK;
        state_nxt = TR_COMMIT_RUN;
      end

      TR_COMMIT_RUN: begin
        if (i_bank_op_done) begin
          done_nxt  = 1'b1;
          state_nxt = TR_IDLE;
        end
      end

      default: state_nxt = TR_IDLE;
    endcase

    // a stop waits for a bank request in flight, so its answer is not lost
    if (stop_nxt && state_r != TR_IDLE && (!op_pending || i_bank_op_done)) begin
      state_nxt = TR_IDLE;
      done_nxt = 1'b0;
      fail_nxt = 1'b0;
      o_bank_op = BANK_OP_NONE;
      o_cap_start = 1'b0;
      o_pass_start = 1'b0;
      o_decide_start = 1'b0;
      add_valid = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TR_IDLE;
      stop_r <= 1'b0;
      pooled_r <= 1'b0;
      verified_r <= 1'b0;
      commit_r <= 1'b0;
      low_drive_r <= 1'b0;
      done_r <= 1'b0;
      fail_r <= 1'b0;
      err_r <= ERR_NONE;
      seg_r <= '0;
      cand_on_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      stop_r  <= stop_nxt;
      if (state_r == TR_IDLE && i_start) pooled_r <= i_pooled;
      verified_r <= verified_nxt;
      commit_r <= commit_nxt;
      low_drive_r <= low_drive_nxt;
      done_r <= done_nxt;
      fail_r <= fail_nxt;
      err_r <= err_nxt;
      seg_r <= seg_nxt;
      cand_on_r <= cand_on_nxt;
    end
  end

  assign o_busy = state_r != TR_IDLE;
  assign o_done = done_r;
  assign o_commit = commit_r;
  assign o_fail = fail_r;
  assign o_err = err_r;
  assign o_verified = verified_r;
  assign o_low_drive = low_drive_r;
  assign o_single = state_r != TR_IDLE && !pooled_r && seg_r != '0;

  assign o_state = state_r;
  assign o_stopping = stop_nxt;
  assign o_pooled = pooled_r;
  assign o_seg = seg_r;
  assign o_cand_on = cand_on_r;
  assign o_want_cand = want_cand;
  assign o_add_valid = add_valid;

  phase_e phase;
  phase_e fail_phase_r;

  always_comb begin
    case (state_r)
      TR_CAP, TR_CAP_RUN, TR_NMSE, TR_NMSE_RUN, TR_POOL, TR_POOL_RUN, TR_NOISE, TR_NOISE_ADD,
          TR_NOISE_MUL:
      phase = PHASE_VERIFY;
      TR_CORRECT, TR_CORRECT_RUN, TR_REPORT_LIVE, TR_REPORT_CAND, TR_DECIDE, TR_DECIDE_RUN,
          TR_COMMIT, TR_COMMIT_RUN:
      phase = PHASE_DECIDE;
      default: phase = PHASE_TRIAL;
    endcase
  end

  // the failure is reported from idle, with the phase it happened in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fail_phase_r <= PHASE_TRIAL;
    else if (fail_nxt) fail_phase_r <= phase;
  end

  assign o_phase = state_r == TR_IDLE && fail_r ? fail_phase_r : phase;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == TR_IDLE);

  a_commit_after_verification :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_COMMIT |-> verified_r && i_running);

  a_trial_not_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_TRIAL |-> i_shadow_open && !i_writing);

  a_pool_back_to_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TR_BACK |-> pooled_r && seg_r != '0);

  a_decide_on_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_decide_start |-> cand_on_r);

  a_decide_from_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decide_start |-> state_r == TR_DECIDE && !stop_nxt);

  a_add_from_sum_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      add_valid |-> state_r inside {TR_POOL, TR_NOISE, TR_CORRECT});
`endif

endmodule
