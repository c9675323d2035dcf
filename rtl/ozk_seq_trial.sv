module ozk_seq_trial
  import ozk_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS
) (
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
    output logic   o_low_drive,

    // chain input of the job's chain and the floor of the verified peak
    input logic [CHAIN_W-1:0] i_chain,
    input logic i_tap_valid,
    input pair_t i_tap_pair,
    input logic [15:0] i_peak_floor,
    input sel_e i_live,
    input logic i_shadow,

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
  logic low_drive_r, low_drive_nxt;
  logic peak_ok_r;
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
    low_drive_nxt = low_drive_r;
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
          low_drive_nxt = 1'b0;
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
      low_drive_r <= 1'b0;
      done_r <= 1'b0;
      fail_r <= 1'b0;
      err_r <= ERR_NONE;
    end else begin
      state_r <= state_nxt;
      stop_r <= stop_nxt;
      verified_r <= verified_nxt;
      commit_r <= commit_nxt;
      low_drive_r <= low_drive_nxt;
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
  assign o_low_drive = low_drive_r;

  // verified peak, the largest |x|^2 at the chain input while the capture runs
  localparam int PEAK_W = 2 * SAMPLE_W;
  localparam int HALF_W = PEAK_W / 2;
  localparam int LANES = 2;
  typedef logic [PEAK_W-1:0] peak_t;

  logic window_r;
  pair_t pair_r;
  logic square_valid_r;
  peak_t [LANES-1:0] square_i_r;
  peak_t [LANES-1:0] square_q_r;
  logic power_valid_r;
  peak_t [LANES-1:0] power_r;
  logic pair_valid_r;
  peak_t pair_peak_r;
  peak_t peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= 1'b0;
      square_valid_r <= 1'b0;
      power_valid_r <= 1'b0;
      pair_valid_r <= 1'b0;
      peak_r <= '0;
    end else begin
      window_r <= state_r == TR_CAP_RUN && i_tap_valid;
      square_valid_r <= window_r;
      power_valid_r <= square_valid_r;
      pair_valid_r <= power_valid_r;
      if (state_r == TR_CAP) begin
        peak_r <= '0;
      end else if (pair_valid_r && pair_peak_r > peak_r) begin
        peak_r <= pair_peak_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r <= i_tap_pair;
    for (int lane = 0; lane < LANES; lane++) begin
      square_i_r[lane] <= peak_t'(pair_r[lane].i * pair_r[lane].i);
      square_q_r[lane] <= peak_t'(pair_r[lane].q * pair_r[lane].q);
      power_r[lane] <= square_i_r[lane] + square_q_r[lane];
    end
    pair_peak_r <= power_r[1] > power_r[0] ? power_r[1] : power_r[0];
  end

  // peak of the set that made each bank committed
  peak_t [CHAINS-1:0][1:0] bank_peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_peak_r <= '0;
    end else if (o_bank_op == BANK_OP_COMMIT) begin
      for (int c = 0; c < CHAINS; c++) begin
        if (i_chain == CHAIN_W'(c)) bank_peak_r[c][i_shadow] <= peak_r;
      end
    end
  end

  // The floor follows the live bank all the time. Both stay fixed from the job
  // start until the decision, which comes an NMSE pass after the capture.
  peak_t live_peak;
  peak_t floor_high_r;
  peak_t floor_low_r;
  peak_t floor_r;
  logic live_bank_r;

  always_comb begin
    live_peak = bank_peak_r[0][i_live == SEL_BANK1];
    for (int c = 0; c < CHAINS; c++) begin
      if (i_chain == CHAIN_W'(c)) live_peak = bank_peak_r[c][i_live == SEL_BANK1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_bank_r <= 1'b0;
      peak_ok_r <= 1'b1;
    end else begin
      live_bank_r <= i_live != SEL_BYPASS;
      peak_ok_r <= !live_bank_r || peak_r >= floor_r;
    end
  end

  // floor(live peak x floor / 2^16) in two 16 x 16 products
  always_ff @(posedge i_clk) begin
    floor_high_r <= peak_t'(live_peak[PEAK_W-1:HALF_W] * i_peak_floor);
    floor_low_r <= peak_t'(live_peak[HALF_W-1:0] * i_peak_floor);
    floor_r <= floor_high_r + (floor_low_r >> HALF_W);
  end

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

  a_commit_at_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_COMMIT |-> peak_ok_r);

  a_decide_from_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decide_start |-> state_r == TR_DECIDE && !stop_nxt);
`endif

endmodule
