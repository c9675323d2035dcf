module ozk_ilc
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input logic i_play_start,
    input cap_mem_e i_play_source,
    input logic [3:0] i_play_log2_n,
    input logic i_play_stop,
    output play_stream_t o_play,
    output logic [CAP_INDEX_W-1:0] o_play_index,
    output logic o_play_new,
    output logic o_play_active,
    output cap_mem_e o_play_buffer,

    output cap_req_t o_cap_play_req,
    input  cap_rsp_t i_cap_play_rsp,
    output cap_req_t o_cap_pass_req,
    input  cap_rsp_t i_cap_pass_rsp,

    output logic o_cond_start,
    output cap_mem_e o_cond_play_buffer,
    output logic [3:0] o_cond_log2_n,
    output cap_mode_e o_cond_mode,
    output logic [2:0] o_cond_log2_l,
    input cond_stream_t i_cond,

    input logic i_pass_start,
    input ilc_pass_e i_pass_kind,
    input logic [ILC_ITER_W-1:0] i_pass_iteration,
    input cap_mem_e i_pass_src,
    input cap_mem_e i_pass_dst,
    input logic [3:0] i_pass_log2_n,
    input logic [2:0] i_pass_log2_l,
    input cap_mode_e i_pass_mode,
    input ilc_cfg_t i_cfg,
    input align_t i_align,
    output logic o_pass_busy,
    output logic o_pass_done,
    output logic o_pass_fail,
    output err_e o_pass_err,
    output fp32_t o_err_norm,
    output fp32_t o_ref_norm,
    output logic [STEP_W-1:0] o_step_used,
    output logic [ILC_HALVING_W-1:0] o_halvings,

    input logic i_gain_extremes_valid,
    input loop_gain_t i_jmin,
    input loop_gain_t i_jmax,
    input loop_gain_t i_loop_jmax,
    output logic [STEP_W-1:0] o_auto_step,
    output logic o_auto_step_valid
);

  logic switch_buffer;
  cap_mem_e switch_target;

  // automatic step, forgotten at every init pass start
  logic step_clear;
  logic auto_known;
  logic auto_busy;

  assign step_clear = i_abort || (i_pass_start && !o_pass_busy && i_pass_kind == PASS_INIT);

  ozk_ilc_step u_step (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(step_clear),
      .i_valid(i_gain_extremes_valid),
      .i_jmin(i_jmin),
      .i_jmax(i_jmax),
      .i_init_gain(i_cfg.init_gain),
      .o_step(o_auto_step),
      .o_valid(o_auto_step_valid),
      .o_known(auto_known),
      .o_busy(auto_busy)
  );

  ozk_ilc_playback u_playback (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_play_start),
      .i_source       (i_play_source),
      .i_log2_n       (i_play_log2_n),
      .i_stop         (i_play_stop),
      .i_abort        (i_abort),
      .i_switch       (switch_buffer),
      .i_switch_buffer(switch_target),
      .o_req          (o_cap_play_req),
      .i_rsp          (i_cap_play_rsp),
      .o_play         (o_play),
      .o_index        (o_play_index),
      .o_new          (o_play_new),
      .o_active       (o_play_active),
      .o_buffer       (o_play_buffer)
  );

  ozk_ilc_pass u_pass (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (i_pass_start),
      .i_abort           (i_abort),
      .i_kind            (i_pass_kind),
      .i_iteration       (i_pass_iteration),
      .i_src             (i_pass_src),
      .i_dst             (i_pass_dst),
      .i_log2_n          (i_pass_log2_n),
      .i_log2_l          (i_pass_log2_l),
      .i_mode            (i_pass_mode),
      .i_cfg             (i_cfg),
      .i_align           (i_align),
      .i_auto_step       (o_auto_step),
      .i_auto_known      (auto_known),
      .i_auto_busy       (auto_busy),
      .i_loop_jmax       (i_loop_jmax),
      .o_cond_start      (o_cond_start),
      .o_cond_play_buffer(o_cond_play_buffer),
      .o_cond_log2_n     (o_cond_log2_n),
      .o_cond_mode       (o_cond_mode),
      .o_cond_log2_l     (o_cond_log2_l),
      .i_cond            (i_cond),
      .o_req             (o_cap_pass_req),
      .i_rsp             (i_cap_pass_rsp),
      .o_busy            (o_pass_busy),
      .o_done            (o_pass_done),
      .o_fail            (o_pass_fail),
      .o_err             (o_pass_err),
      .o_err_norm        (o_err_norm),
      .o_ref_norm        (o_ref_norm),
      .o_step_used       (o_step_used),
      .o_halvings        (o_halvings),
      .o_switch          (switch_buffer),
      .o_switch_buffer   (switch_target)
  );

`ifndef SYNTHESIS
  property p_done_or_fail;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_pass_done && o_pass_fail);
  endproperty
  a_done_or_fail :
  assert property (p_done_or_fail);

  property p_diverged_after_halving;
    @(posedge i_clk) disable iff (!i_rst_n) o_pass_fail && o_pass_err == ERR_DIVERGED |-> o_halvings != '0;
  endproperty
  a_diverged_after_halving :
  assert property (p_diverged_after_halving);

  property p_switch_after_update;
    @(posedge i_clk) disable iff (!i_rst_n) switch_buffer |-> o_pass_done;
  endproperty
  a_switch_after_update :
  assert property (p_switch_after_update);

  // an abort ends the pass within PASS_ABORT_CLOCKS and the playback on the next clock
  localparam int PASS_ABORT_CLOCKS = CAP_SLOTS;
  localparam int ABORT_COUNT_W = $clog2(PASS_ABORT_CLOCKS + 2);

  logic [ABORT_COUNT_W-1:0] since_abort_r;
  logic abort_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_seen_r  <= 1'b0;
      since_abort_r <= '0;
    end else if (i_abort) begin
      abort_seen_r  <= 1'b1;
      since_abort_r <= ABORT_COUNT_W'(1);
    end else if (abort_seen_r && o_pass_busy) begin
      since_abort_r <= since_abort_r + 1'b1;
    end else begin
      abort_seen_r <= 1'b0;
    end
  end

  property p_abort_ends_pass;
    @(posedge i_clk) disable iff (!i_rst_n) abort_seen_r |-> since_abort_r <= ABORT_COUNT_W'(PASS_ABORT_CLOCKS);
  endproperty
  a_abort_ends_pass :
  assert property (p_abort_ends_pass);

  property p_no_end_after_abort;
    @(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_pass_done && !o_pass_fail && !switch_buffer;
  endproperty
  a_no_end_after_abort :
  assert property (p_no_end_after_abort);

  property p_abort_stops_playback;
    @(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_play.valid && !o_play_active;
  endproperty
  a_abort_stops_playback :
  assert property (p_abort_stops_playback);
`endif

endmodule
