module ozk_seq_score
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_start,
    input  seq_step_e i_step,
    input  logic      i_stop,
    input  job_e      i_job,
    output logic      o_busy,
    output logic      o_done,
    output logic      o_fail,
    output err_e      o_err,
    output phase_e    o_phase,
    output logic      o_ref_done,

    // chain back on its live set and receiver settled
    input logic i_live_restored,
    input logic i_steer_ready,

    output logic o_play_start,
    input  logic i_play_new,

    output logic        o_cap_start,
    output cap_mode_e   o_cap_mode,
    input  seq_answer_t i_cap,

    output logic        o_pass_start,
    output ilc_pass_e   o_pass_kind,
    input  seq_answer_t i_pass,
    output logic        o_take_norms,

    // NMSE alarm of MONITOR
    output logic o_decide_start,
    input  logic i_decide_done,
    input  logic i_decide_pass,
    output logic o_alarm
);

  typedef enum logic [3:0] {
    SC_IDLE       = 4'd0,
    SC_REF        = 4'd1,
    SC_REF_WAIT   = 4'd2,
    SC_PLAY       = 4'd3,
    SC_SETTLE     = 4'd4,
    SC_CAP        = 4'd5,
    SC_CAP_WAIT   = 4'd6,
    SC_PASS       = 4'd7,
    SC_PASS_WAIT  = 4'd8,
    SC_ALARM      = 4'd9,
    SC_ALARM_WAIT = 4'd10
  } score_state_e;

  score_state_e state_r, state_nxt;
  seq_step_e step_r;
  logic live;
  logic fresh_r;
  logic done_nxt;
  logic fail_nxt;
  logic alarm_nxt;
  err_e err_r, err_nxt;
  logic done_r;
  logic fail_r;
  logic alarm_r;

  assign live = step_r == STEP_LIVE;

  always_comb begin
    state_nxt = state_r;
    done_nxt = 1'b0;
    fail_nxt = 1'b0;
    alarm_nxt = 1'b0;
    err_nxt = err_r;
    o_ref_done = 1'b0;
    o_play_start = 1'b0;
    o_cap_start = 1'b0;
    o_cap_mode = live ? CAP_MODE_LIVE : CAP_MODE_AVERAGED;
    o_pass_start = 1'b0;
    o_pass_kind = live && i_job == JOB_TRACK ? PASS_TRACK : PASS_NMSE;
    o_take_norms = 1'b0;
    o_decide_start = 1'b0;

    case (state_r)
      SC_IDLE: begin
        if (i_start) begin
          case (i_step)
            STEP_REF: state_nxt = SC_REF;
            STEP_BASELINE: state_nxt = SC_PLAY;
            default: state_nxt = SC_CAP;
          endcase
        end
      end

      // reference capture from the chain input
      SC_REF: begin
        o_cap_mode = CAP_MODE_REFERENCE;
        if (!i_cap.busy) begin
          o_cap_start = 1'b1;
          state_nxt   = SC_REF_WAIT;
        end
      end

      SC_REF_WAIT: begin
        if (i_cap.fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_cap.err;
          state_nxt = SC_IDLE;
        end else if (i_cap.done) begin
          o_ref_done = 1'b1;
          done_nxt   = 1'b1;
          state_nxt  = SC_IDLE;
        end
      end

      // baseline: yd through the live set
      SC_PLAY: begin
        o_play_start = 1'b1;
        state_nxt = SC_SETTLE;
      end

      SC_SETTLE: begin
        if (i_live_restored && i_steer_ready && fresh_r) state_nxt = SC_CAP;
      end

      // averaged capture of the baseline, or a live capture
      SC_CAP: begin
        if (!i_cap.busy) begin
          o_cap_start = 1'b1;
          state_nxt   = SC_CAP_WAIT;
        end
      end

      SC_CAP_WAIT: begin
        if (i_cap.fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_cap.err;
          state_nxt = SC_IDLE;
        end else if (i_cap.done) begin
          state_nxt = SC_PASS;
        end
      end

      SC_PASS: begin
        if (!i_pass.busy) begin
          o_pass_start = 1'b1;
          state_nxt = SC_PASS_WAIT;
        end
      end

      SC_PASS_WAIT: begin
        if (i_pass.fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_pass.err;
          state_nxt = SC_IDLE;
        end else if (i_pass.done) begin
          o_take_norms = 1'b1;
          if (live && i_job == JOB_MONITOR) begin
            state_nxt = SC_ALARM;
          end else begin
            done_nxt  = 1'b1;
            state_nxt = SC_IDLE;
          end
        end
      end

      SC_ALARM: begin
        o_decide_start = 1'b1;
        state_nxt = SC_ALARM_WAIT;
      end

      SC_ALARM_WAIT: begin
        if (i_decide_done) begin
          alarm_nxt = !i_decide_pass;
          done_nxt  = 1'b1;
          state_nxt = SC_IDLE;
        end
      end

      default: state_nxt = SC_IDLE;
    endcase

    if (i_stop && state_r != SC_IDLE) begin
      state_nxt = SC_IDLE;
      done_nxt = 1'b0;
      fail_nxt = 1'b0;
      alarm_nxt = 1'b0;
      o_ref_done = 1'b0;
      o_play_start = 1'b0;
      o_cap_start = 1'b0;
      o_pass_start = 1'b0;
      o_take_norms = 1'b0;
      o_decide_start = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SC_IDLE;
      step_r  <= STEP_REF;
      fresh_r <= 1'b0;
      done_r  <= 1'b0;
      fail_r  <= 1'b0;
      alarm_r <= 1'b0;
      err_r   <= ERR_NONE;
    end else begin
      state_r <= state_nxt;
      done_r  <= done_nxt;
      fail_r  <= fail_nxt;
      alarm_r <= alarm_nxt;
      err_r   <= err_nxt;
      if (state_r == SC_IDLE && i_start) step_r <= i_step;
      if (o_play_start) begin
        fresh_r <= 1'b0;
      end else if (i_play_new) begin
        fresh_r <= 1'b1;
      end
    end
  end

  assign o_busy  = state_r != SC_IDLE;
  assign o_done  = done_r;
  assign o_fail  = fail_r;
  assign o_err   = err_r;
  assign o_alarm = alarm_r;

  phase_e phase;
  phase_e last_phase_r;

  always_comb begin
    case (state_r)
      SC_REF, SC_REF_WAIT: phase = PHASE_REF;
      SC_CAP, SC_CAP_WAIT: phase = live ? PHASE_CAPTURE : PHASE_BASELINE;
      SC_PASS, SC_PASS_WAIT: begin
        if (!live) phase = PHASE_BASELINE;
        else phase = i_job == JOB_TRACK ? PHASE_UPDATE : PHASE_VERIFY;
      end
      SC_ALARM, SC_ALARM_WAIT: phase = PHASE_DECIDE;
      default: phase = PHASE_BASELINE;
    endcase
  end

  // the answer is reported from idle, with the phase of the step it ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_phase_r <= PHASE_IDLE;
    else if (state_r != SC_IDLE) last_phase_r <= phase;
  end

  assign o_phase = state_r == SC_IDLE ? last_phase_r : phase;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SC_IDLE);

  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_fail));

  a_alarm_of_monitor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_decide_start |-> i_job == JOB_MONITOR);
`endif

endmodule
