module ozk_seq_report
  import ozk_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,

    // job sequence
    input logic i_busy,
    input logic i_starting,
    input logic i_ending,
    input logic i_begin,
    input job_e i_job,
    input logic [CHAIN_W-1:0] i_chain,
    input phase_e i_phase,
    input err_e i_result,
    input logic [ILC_ITER_W-1:0] i_iteration,
    input logic i_playing,
    input log_entry_t i_log,
    input logic i_done,
    input logic i_error,
    input logic i_alarm,

    // norms of a live score or of a trial set
    input logic  i_take_live,
    input fp32_t i_err_norm,
    input fp32_t i_ref_norm,
    input logic  i_trial_report,
    input logic  i_trial_report_candidate,
    input fp32_t i_trial_report_err,
    input fp32_t i_trial_report_ref,

    // register block and datapath
    output job_status_t o_job_status,
    output log_entry_t o_log,
    output logic o_job_done,
    output logic o_job_error,
    output logic o_nmse_alarm,
    output nmse_update_t o_nmse,
    output orx_steer_t o_orx_steer,
    output logic [CHAINS-1:0] o_src_play
);

  logic [31:0] clocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clocks_r <= '0;
      o_log <= '0;
      o_job_done <= 1'b0;
      o_job_error <= 1'b0;
      o_nmse_alarm <= 1'b0;
      o_nmse <= '0;
    end else begin
      o_log <= i_log;
      o_job_done <= i_done;
      o_job_error <= i_error;
      o_nmse_alarm <= i_alarm;

      if (i_begin) begin
        clocks_r <= 32'd1;
      end else if (i_busy && clocks_r != '1) begin
        clocks_r <= clocks_r + 1'b1;
      end

      o_nmse <= '0;
      if (i_take_live) begin
        o_nmse.valid <= 1'b1;
        o_nmse.chain <= i_chain;
        o_nmse.candidate <= 1'b0;
        o_nmse.error_norm <= i_err_norm;
        o_nmse.reference_norm <= i_ref_norm;
      end else if (i_trial_report) begin
        o_nmse.valid <= 1'b1;
        o_nmse.chain <= i_chain;
        o_nmse.candidate <= i_trial_report_candidate;
        o_nmse.error_norm <= i_trial_report_err;
        o_nmse.reference_norm <= i_trial_report_ref;
      end
    end
  end

  always_comb begin
    o_src_play = '0;
    for (int c = 0; c < CHAINS; c++) begin
      o_src_play[c] = i_playing && i_chain == CHAIN_W'(c);
    end
  end

  assign o_orx_steer.valid = i_busy && i_job != JOB_REF_CAPTURE;
  assign o_orx_steer.chain = i_chain;

  always_comb begin
    o_job_status = '0;
    o_job_status.busy = i_busy;
    o_job_status.job = i_job;
    o_job_status.chain = i_chain;
    o_job_status.phase = i_phase;
    o_job_status.result = i_result;
    o_job_status.iteration = i_iteration;
    o_job_status.clocks = clocks_r;
  end

`ifndef SYNTHESIS
  // low in the first clock out of reset, whose $past values predate the reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  a_job_ends_with_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_valid_r && $fell(
      i_busy
  ) && !$past(
      i_starting
  ) |-> o_job_done ^ o_job_error);

  a_answer_only_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      past_valid_r && (o_job_done || o_job_error) |-> $past(
      i_ending
  ));

  a_result_held_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_valid_r && !i_busy && !$past(
      i_busy
  ) |-> $stable(
      o_job_status.result
  ));
`endif

endmodule
