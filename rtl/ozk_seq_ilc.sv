module ozk_seq_ilc
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_stop,
    input logic [ILC_ITER_W-1:0] i_iterations,
    input logic i_estimate,
    output logic o_busy,
    output logic o_done,
    output logic o_fail,
    output err_e o_err,
    output phase_e o_phase,
    output logic [ILC_ITER_W-1:0] o_iteration,
    output cap_mem_e o_last_buffer,

    // chain in bypass and receiver settled
    input logic i_bypass_reached,
    input logic i_steer_ready,

    output logic o_cap_start,
    input  logic i_cap_busy,
    input  logic i_cap_done,
    input  logic i_cap_fail,
    input  err_e i_cap_err,

    output logic o_play_start,
    input logic i_play_new,
    input cap_mem_e i_play_buffer,
    output logic o_pass_start,
    output ilc_pass_e o_pass_kind,
    output cap_mem_e o_pass_src,
    output cap_mem_e o_pass_dst,
    input logic i_pass_busy,
    input logic i_pass_done,
    input logic i_pass_fail,
    input err_e i_pass_err,

    output logic o_gram_start,

    // alignment estimate on the first averaged capture
    output logic o_align_start,
    input  logic i_align_done,
    input  logic i_align_fail,
    input  err_e i_align_err
);

  typedef enum logic [3:0] {
    IT_IDLE      = 4'd0,
    IT_INIT      = 4'd1,
    IT_INIT_RUN  = 4'd2,
    IT_PLAY      = 4'd3,
    IT_SETTLE    = 4'd4,
    IT_CAP       = 4'd5,
    IT_CAP_RUN   = 4'd6,
    IT_PASS      = 4'd7,
    IT_PASS_RUN  = 4'd8,
    IT_SWITCH    = 4'd9,
    IT_ALIGN     = 4'd10,
    IT_ALIGN_RUN = 4'd11
  } ilc_state_e;

  ilc_state_e state_r, state_nxt;
  logic [ILC_ITER_W-1:0] iterations_r;
  logic estimate_r;
  logic [ILC_ITER_W-1:0] iteration_r, iteration_nxt;
  logic fresh_r;
  logic done_nxt;
  logic fail_nxt;
  err_e err_r, err_nxt;
  logic done_r;
  logic fail_r;

  cap_mem_e source;
  cap_mem_e destination;

  // u(k) sits in PLAY0 for odd k
  assign source = iteration_r[0] ? CAP_MEM_PLAY0 : CAP_MEM_PLAY1;
  assign destination = iteration_r[0] ? CAP_MEM_PLAY1 : CAP_MEM_PLAY0;

  always_comb begin
    state_nxt = state_r;
    iteration_nxt = iteration_r;
    done_nxt = 1'b0;
    fail_nxt = 1'b0;
    err_nxt = err_r;
    o_cap_start = 1'b0;
    o_play_start = 1'b0;
    o_pass_start = 1'b0;
    o_pass_kind = PASS_UPDATE;
    o_pass_src = source;
    o_pass_dst = destination;
    o_gram_start = 1'b0;
    o_align_start = 1'b0;

    case (state_r)
      IT_IDLE: begin
        if (i_start) begin
          iteration_nxt = '0;
          state_nxt = IT_INIT;
        end
      end

      // u1 from yd, with the Gram passes started beside it
      IT_INIT: begin
        if (!i_pass_busy) begin
          o_pass_start = 1'b1;
          o_pass_kind = PASS_INIT;
          o_pass_src = CAP_MEM_PLAY0;
          o_pass_dst = CAP_MEM_PLAY0;
          o_gram_start = 1'b1;
          state_nxt = IT_INIT_RUN;
        end
      end

      IT_INIT_RUN: begin
        if (i_pass_fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_pass_err;
          state_nxt = IT_IDLE;
        end else if (i_pass_done) begin
          state_nxt = IT_PLAY;
        end
      end

      IT_PLAY: begin
        o_play_start = 1'b1;
        iteration_nxt = ILC_ITER_W'(1);
        state_nxt = IT_SETTLE;
      end

      IT_SETTLE: begin
        if (i_bypass_reached && i_steer_ready && fresh_r) state_nxt = IT_CAP;
      end

      // one capture and one update pass per iteration
      IT_CAP: begin
        if (!i_cap_busy) begin
          o_cap_start = 1'b1;
          state_nxt   = IT_CAP_RUN;
        end
      end

      IT_CAP_RUN: begin
        if (i_cap_fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_cap_err;
          state_nxt = IT_IDLE;
        end else if (i_cap_done) begin
          state_nxt = estimate_r && iteration_r == ILC_ITER_W'(1) ? IT_ALIGN : IT_PASS;
        end
      end

      IT_ALIGN: begin
        o_align_start = 1'b1;
        state_nxt = IT_ALIGN_RUN;
      end

      IT_ALIGN_RUN: begin
        if (i_align_fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_align_err;
          state_nxt = IT_IDLE;
        end else if (i_align_done) begin
          state_nxt = IT_PASS;
        end
      end

      IT_PASS: begin
        if (!i_pass_busy) begin
          o_pass_start = 1'b1;
          state_nxt = IT_PASS_RUN;
        end
      end

      IT_PASS_RUN: begin
        if (i_pass_fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_pass_err;
          state_nxt = IT_IDLE;
        end else if (i_pass_done) begin
          state_nxt = IT_SWITCH;
        end
      end

      // the playback moves to the new buffer a few words after the pass
      IT_SWITCH: begin
        if (fresh_r && i_play_buffer == destination) begin
          if (iteration_r == iterations_r) begin
            done_nxt  = 1'b1;
            state_nxt = IT_IDLE;
          end else begin
            iteration_nxt = iteration_r + 1'b1;
            state_nxt = IT_CAP;
          end
        end
      end

      default: state_nxt = IT_IDLE;
    endcase

    if (i_stop && state_r != IT_IDLE) begin
      state_nxt = IT_IDLE;
      done_nxt = 1'b0;
      fail_nxt = 1'b0;
      o_cap_start = 1'b0;
      o_pass_start = 1'b0;
      o_play_start = 1'b0;
      o_gram_start = 1'b0;
      o_align_start = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IT_IDLE;
      iterations_r <= '0;
      estimate_r <= 1'b0;
      iteration_r <= '0;
      fresh_r <= 1'b0;
      done_r <= 1'b0;
      fail_r <= 1'b0;
      err_r <= ERR_NONE;
    end else begin
      state_r <= state_nxt;
      iteration_r <= iteration_nxt;
      done_r <= done_nxt;
      fail_r <= fail_nxt;
      err_r <= err_nxt;
      if (state_r == IT_IDLE && i_start) begin
        iterations_r <= i_iterations;
        estimate_r   <= i_estimate;
      end
      if (o_play_start || (o_pass_start && o_pass_kind == PASS_UPDATE)) begin
        fresh_r <= 1'b0;
      end else if (i_play_new) begin
        fresh_r <= 1'b1;
      end
    end
  end

  assign o_busy = state_r != IT_IDLE;
  assign o_done = done_r;
  assign o_fail = fail_r;
  assign o_err = err_r;
  assign o_iteration = iteration_r;

  // u* is the buffer the last update pass wrote
  assign o_last_buffer = iteration_r[0] ? CAP_MEM_PLAY1 : CAP_MEM_PLAY0;

  phase_e phase;
  phase_e fail_phase_r;

  always_comb begin
    case (state_r)
      IT_INIT, IT_INIT_RUN: phase = PHASE_INIT;
      IT_PLAY, IT_SETTLE: phase = PHASE_SETTLE;
      IT_CAP, IT_CAP_RUN: phase = PHASE_CAPTURE;
      IT_ALIGN, IT_ALIGN_RUN: phase = PHASE_ALIGN;
      default: phase = PHASE_UPDATE;
    endcase
  end

  // the failure is reported from idle, with the phase it happened in
  always_ff @(posedge i_clk) begin
    if (fail_nxt) fail_phase_r <= phase;
  end

  assign o_phase = state_r == IT_IDLE && fail_r ? fail_phase_r : phase;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == IT_IDLE);

  a_capture_in_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap_start |-> i_bypass_reached);

  a_align_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_align_start |-> estimate_r && iteration_r == ILC_ITER_W'(1));

  a_iteration_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == IT_CAP |-> iteration_r != '0 && iteration_r <= iterations_r);
`endif

endmodule
