module ozk_seq_trial
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_start,
    input  logic   i_stop,
    output logic   o_busy,
    output logic   o_done,
    output logic   o_commit,
    output logic   o_fail,
    output err_e   o_err,
    output phase_e o_phase,
    output logic   o_verified,

    // shadow bank and trial state of the job's chain
    input logic i_shadow_open,
    input logic i_writing,
    input logic i_running,
    output bank_op_e o_bank_op,
    input logic i_bank_op_done,
    input logic i_bank_op_ok,

    output logic o_cap_start,
    input  logic i_cap_busy,
    input  logic i_cap_done,
    input  logic i_cap_fail,
    input  err_e i_cap_err,

    output logic o_pass_start,
    input  logic i_pass_busy,
    input  logic i_pass_done,
    input  logic i_pass_fail,
    input  err_e i_pass_err,
    output logic o_take_norms,

    output logic o_decide_start,
    input  logic i_decide_done,
    input  logic i_decide_pass
);

  typedef enum logic [3:0] {
    TR_IDLE       = 4'd0,
    TR_ARM        = 4'd1,
    TR_ARM_WAIT   = 4'd2,
    TR_RUN        = 4'd3,
    TR_CAP        = 4'd4,
    TR_CAP_RUN    = 4'd5,
    TR_NMSE       = 4'd6,
    TR_NMSE_RUN   = 4'd7,
    TR_DECIDE     = 4'd8,
    TR_DECIDE_RUN = 4'd9,
    TR_COMMIT     = 4'd10,
    TR_COMMIT_RUN = 4'd11
  } trial_state_e;

  trial_state_e state_r, state_nxt;
  logic stop_r, stop_nxt;
  logic verified_r, verified_nxt;
  logic commit_r, commit_nxt;
  logic done_r, done_nxt;
  logic fail_r, fail_nxt;
  err_e err_r, err_nxt;
  logic op_pending;

  assign op_pending = state_r == TR_ARM_WAIT || state_r == TR_COMMIT_RUN;

  always_comb begin
    state_nxt = state_r;
    stop_nxt = stop_r || (i_stop && state_r != TR_IDLE);
    verified_nxt = verified_r;
    commit_nxt = commit_r;
    done_nxt = 1'b0;
    fail_nxt = 1'b0;
    err_nxt = err_r;
    o_bank_op = BANK_OP_NONE;
    o_cap_start = 1'b0;
    o_pass_start = 1'b0;
    o_take_norms = 1'b0;
    o_decide_start = 1'b0;

    case (state_r)
      TR_IDLE: begin
        stop_nxt = 1'b0;
        if (i_start) begin
          verified_nxt = 1'b0;
          commit_nxt = 1'b0;
          state_nxt = TR_ARM;
        end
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
        if (i_running) state_nxt = TR_CAP;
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
          verified_nxt = 1'b1;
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
          o_take_norms = 1'b1;
          state_nxt = TR_DECIDE;
        end
      end

      TR_DECIDE: begin
        o_decide_start = 1'b1;
        state_nxt = TR_DECIDE_RUN;
      end

      TR_DECIDE_RUN: begin
        if (i_decide_done) begin
          commit_nxt = i_decide_pass;
          state_nxt  = TR_COMMIT;
        end
      end

      // the bank manager logs a rollback itself
      TR_COMMIT: begin
        o_bank_op = commit_r ? BANK_OP_COMMIT : BANK_OP_ROLLBACK;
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
      o_take_norms = 1'b0;
      o_decide_start = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TR_IDLE;
      stop_r <= 1'b0;
      verified_r <= 1'b0;
      commit_r <= 1'b0;
      done_r <= 1'b0;
      fail_r <= 1'b0;
      err_r <= ERR_NONE;
    end else begin
      state_r <= state_nxt;
      stop_r <= stop_nxt;
      verified_r <= verified_nxt;
      commit_r <= commit_nxt;
      done_r <= done_nxt;
      fail_r <= fail_nxt;
      err_r <= err_nxt;
    end
  end

  assign o_busy = state_r != TR_IDLE;
  assign o_done = done_r;
  assign o_commit = commit_r;
  assign o_fail = fail_r;
  assign o_err = err_r;
  assign o_verified = verified_r;

  phase_e phase;
  phase_e fail_phase_r;

  always_comb begin
    case (state_r)
      TR_CAP, TR_CAP_RUN, TR_NMSE, TR_NMSE_RUN: phase = PHASE_VERIFY;
      TR_DECIDE, TR_DECIDE_RUN, TR_COMMIT, TR_COMMIT_RUN: phase = PHASE_DECIDE;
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

  a_decide_from_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decide_start |-> state_r == TR_DECIDE && !stop_nxt);
`endif

endmodule
