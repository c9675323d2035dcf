module ozk_solver_seq
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
  import ozk_solver_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_start,
    input  solve_mode_e i_mode,
    input  solver_cfg_t i_cfg,
    output logic        o_accept,
    output logic        o_idle,
    output logic        o_busy,
    output logic        o_done,
    output logic        o_fail,
    output err_e        o_err,

    output solver_slot_t                   o_slot,
    output logic                           o_read_request,
    output logic         [GRAM_ADDR_W-1:0] o_read_addr,
    input  logic                           i_write_request,
    output logic                           o_diagonal_write,
    output logic         [GRAM_ADDR_W-1:0] o_diagonal_addr,
    output cfp32_t                         o_diagonal_data,
    output logic         [    COEFF_W-1:0] o_step,

    input logic                      i_result_valid,
    input logic        [COEFF_W-1:0] i_result_index,
    input solver_tag_e               i_result_tag,
    input cfp32_t                    i_result,
    input logic                      i_mac_active,

    output logic  o_rsqrt_start,
    input  logic  i_rsqrt_ready,
    input  logic  i_rsqrt_valid,
    input  fp32_t i_rsqrt_data,

    output logic  o_compare_valid,
    output fp32_t o_compare_value,
    output fp32_t o_compare_limit,
    input  logic  i_compare_done,
    input  logic  i_compare_greater,

    output logic                 o_theta_rd_req,
    output logic   [COEFF_W-1:0] o_theta_rd_index,
    input  logic                 i_theta_rd_gnt,
    input  logic                 i_theta_rd_valid,
    input  cfp32_t               i_theta_rd_data,

    output logic               o_out_issue,
    output logic [COEFF_W-1:0] o_out_index,
    input  logic               i_theta_wr_valid,
    input  logic               i_theta_wr_gnt
);

  localparam int INDEX_W = COEFF_W;
  localparam int POSITION_W = SOLVER_POSITION_W;
  localparam int GAP_W = SOLVER_GAP_W;

  // latched job
  solve_mode_e mode_r;
  solver_cfg_t cfg_r;

  // control
  solver_state_e state_r;
  solver_state_e state_nxt;
  logic [INDEX_W-1:0] step_r;
  logic [INDEX_W-1:0] step_nxt;
  logic [POSITION_W-1:0] position_r;
  logic [POSITION_W-1:0] position_nxt;
  logic [POSITION_W-1:0] term_r;
  logic [POSITION_W-1:0] term_nxt;
  logic [GAP_W-1:0] gap_r;
  logic [GAP_W-1:0] gap_nxt;
  logic [POSITION_W-1:0] results_r;
  logic busy_r;
  logic done_r;
  logic fail_r;
  err_e err_r;
  err_e fail_code_r;
  err_e fail_code_nxt;
  logic fail_nxt;

  // values
  fp32_t delta;
  fp32_t pivot;
  fp32_t pivot_max;
  logic [INDEX_W-1:0] pivot_min_index;
  fp32_t [COEFFS-1:0] recip;
  fp32_t rsqrt_result;
  logic rsqrt_done;
  logic pivot_fail;
  cfp32_t step_value_r;
  cfp32_t pending_v_r;
  logic [INDEX_W-1:0] pending_v_index_r;
  logic pending_v_r_valid;
  logic next_value_valid_r;
  logic [COEFF_W-1:0] theta_index_r;

  // issue
  solver_slot_t slot_nxt;
  solver_slot_t slot_r;
  logic read_request;
  logic [GRAM_ADDR_W-1:0] read_addr;
  logic port_free;
  logic diagonal_write;
  logic scale_issue;
  logic back_phase;
  logic rsqrt_start;
  logic compare_valid;
  fp32_t compare_value;
  fp32_t compare_limit;
  logic theta_rd_req;

  // inputs under their working names
  logic result_valid;
  logic [INDEX_W-1:0] result_index;
  solver_tag_e result_tag;
  cfp32_t result;
  logic mac_active;
  logic rsqrt_ready;
  logic rsqrt_valid;
  fp32_t rsqrt_data;
  logic compare_done;
  logic compare_greater;

  assign result_valid = i_result_valid;
  assign result_index = i_result_index;
  assign result_tag = i_result_tag;
  assign result = i_result;
  assign mac_active = i_mac_active;
  assign rsqrt_ready = i_rsqrt_ready;
  assign rsqrt_valid = i_rsqrt_valid;
  assign rsqrt_data = i_rsqrt_data;
  assign compare_done = i_compare_done;
  assign compare_greater = i_compare_greater;

  logic [INDEX_W-1:0] position_index;

  assign position_index = position_r[INDEX_W-1:0];
  assign back_phase = state_r inside {ST_BACK_INIT, ST_BACK_STEP, ST_BACK_UPDATE};
  assign port_free = !i_write_request;

  // issue of a pending y or x scale, ahead of any update term
  solver_plan_t plan_hold;
  solver_plan_t factor_plan;
  solver_plan_t solve_plan;
  solver_plan_t plan;

  always_comb begin
    plan_hold.state = state_r;
    plan_hold.step = step_r;
    plan_hold.position = position_r;
    plan_hold.term = term_r;
    plan_hold.gap = gap_r == '0 ? '0 : gap_r - 1'b1;
    plan_hold.slot = IDLE_SLOT;
    plan_hold.read_request = 1'b0;
    plan_hold.read_addr = '0;
    plan_hold.diagonal_write = 1'b0;
    plan_hold.compare_valid = 1'b0;
    plan_hold.compare_value = result.re;
    plan_hold.compare_limit = cfg_r.cond_limit;
    plan_hold.fail = 1'b0;
    plan_hold.fail_code = ERR_NONE;
    scale_issue = 1'b0;

    if (pending_v_r_valid) begin
      scale_issue = 1'b1;
      plan_hold.slot.valid = 1'b1;
      plan_hold.slot.last = 1'b1;
      plan_hold.slot.b_source = B_VALUE;
      plan_hold.slot.index = pending_v_index_r;
      plan_hold.slot.tag = back_phase ? TAG_BACK_X : TAG_FORWARD_Y;
      plan_hold.slot.a_value = pending_v_r;
      plan_hold.slot.b_value = real_value(recip[pending_v_index_r]);
    end
  end

  // trace, rows of U, pivots and condition estimate
  ozk_solver_seq_factor u_factor_plan (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_state          (state_r),
      .i_plan           (plan_hold),
      .i_start          (i_start),
      .i_loading        (cfg_r.loading),
      .i_step           (step_r),
      .i_position       (position_r),
      .i_term           (term_r),
      .i_gap            (gap_r),
      .i_results        (results_r),
      .i_port_free      (port_free),
      .i_result_valid   (result_valid),
      .i_result_tag     (result_tag),
      .i_result_re      (result.re),
      .i_delta          (delta),
      .i_pivot_max      (pivot_max),
      .i_pivot_min_index(pivot_min_index),
      .i_rsqrt_result   (rsqrt_result),
      .i_recip          (recip),
      .i_rsqrt_done     (rsqrt_done),
      .i_compare_done   (compare_done),
      .i_compare_greater(compare_greater),
      .o_plan           (factor_plan)
  );

  // substitutions, tracking update, norm check and theta out
  ozk_solver_seq_solve u_solve_plan (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state           (state_r),
      .i_plan            (plan_hold),
      .i_mode            (mode_r),
      .i_mu              (cfg_r.mu),
      .i_norm_limit      (cfg_r.norm_limit),
      .i_step            (step_r),
      .i_position        (position_r),
      .i_gap             (gap_r),
      .i_results         (results_r),
      .i_port_free       (port_free),
      .i_scale_issue     (scale_issue),
      .i_result_valid    (result_valid),
      .i_result_tag      (result_tag),
      .i_result_re       (result.re),
      .i_next_value_valid(next_value_valid_r),
      .i_step_value      (step_value_r),
      .i_compare_done    (compare_done),
      .i_compare_greater (compare_greater),
      .i_theta_rd_valid  (i_theta_rd_valid),
      .i_theta_rd_data   (i_theta_rd_data),
      .i_theta_index     (theta_index_r),
      .i_theta_wr_valid  (i_theta_wr_valid),
      .i_theta_wr_gnt    (i_theta_wr_gnt),
      .i_mac_active      (mac_active),
      .i_rsqrt_ready     (rsqrt_ready),
      .o_plan            (solve_plan)
  );

  // The factorization states come first in solver_state_e, so one compare
  // picks the half of the schedule. The pivot can come out while the last
  // round is still issuing.
  always_comb begin
    plan = state_r <= ST_COND_CHECK ? factor_plan : solve_plan;
    if (pivot_fail) begin
      plan.fail = 1'b1;
      plan.fail_code = ERR_PIVOT;
      plan.state = ST_FAIL;
      plan.slot = IDLE_SLOT;
    end
  end

  assign state_nxt = plan.state;
  assign step_nxt = plan.step;
  assign position_nxt = plan.position;
  assign term_nxt = plan.term;
  assign gap_nxt = plan.gap;
  assign slot_nxt = plan.slot;
  assign read_request = plan.read_request;
  assign read_addr = plan.read_addr;
  assign diagonal_write = plan.diagonal_write;
  assign compare_valid = plan.compare_valid;
  assign compare_value = plan.compare_value;
  assign compare_limit = plan.compare_limit;
  assign fail_nxt = plan.fail;
  assign fail_code_nxt = plan.fail_code;

  // control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      step_r <= '0;
      position_r <= '0;
      term_r <= '0;
      gap_r <= '0;
      results_r <= '0;
      slot_r <= IDLE_SLOT;
      busy_r <= 1'b0;
      done_r <= 1'b0;
      fail_r <= 1'b0;
      err_r <= ERR_NONE;
      fail_code_r <= ERR_NONE;
    end else begin
      state_r <= state_nxt;
      step_r <= step_nxt;
      position_r <= position_nxt;
      term_r <= term_nxt;
      gap_r <= gap_nxt;
      slot_r <= slot_nxt;
      done_r <= state_r == ST_DONE;
      fail_r <= state_r == ST_FAIL && state_nxt == ST_IDLE;
      if (state_r == ST_FAIL && state_nxt == ST_IDLE) err_r <= fail_code_r;
      if (fail_nxt) fail_code_r <= fail_code_nxt;

      if (state_r == ST_IDLE && i_start) begin
        busy_r <= 1'b1;
      end else if (state_r != ST_IDLE && state_nxt == ST_IDLE) begin
        busy_r <= 1'b0;
      end

      // results of the issuing phase
      if (state_nxt != state_r && state_nxt inside {ST_ROW, ST_SCALE, ST_TRACK_UPDATE}) begin
        results_r <= '0;
      end else if (result_valid && result_tag inside {TAG_ROW, TAG_SCALE, TAG_TRACK}) begin
        results_r <= results_r + 1'b1;
      end
    end
  end

  // job parameters
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      mode_r <= i_mode;
      cfg_r  <= i_cfg;
    end
  end

  // pivots, loading and reciprocals
  ozk_solver_factor u_factor (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_idle           (state_r == ST_IDLE),
      .i_step           (step_r),
      .i_diagonal       (state_r == ST_DIAGONAL),
      .i_result_valid   (result_valid),
      .i_result_index   (result_index),
      .i_result_tag     (result_tag),
      .i_result_re      (result.re),
      .i_rsqrt_valid    (rsqrt_valid),
      .i_rsqrt_data     (rsqrt_data),
      .o_rsqrt_start    (rsqrt_start),
      .o_rsqrt_done     (rsqrt_done),
      .o_pivot_fail     (pivot_fail),
      .o_delta          (delta),
      .o_pivot          (pivot),
      .o_pivot_max      (pivot_max),
      .o_pivot_min_index(pivot_min_index),
      .o_rsqrt_result   (rsqrt_result),
      .o_recip          (recip)
  );

  // substitution values
  ozk_solver_substitution u_substitution (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_idle         (state_r == ST_IDLE),
      .i_at_step      (state_r inside {ST_FORWARD_STEP, ST_BACK_STEP}),
      .i_result_valid (result_valid),
      .i_result_index (result_index),
      .i_result_tag   (result_tag),
      .i_result       (result),
      .o_pending_valid(pending_v_r_valid),
      .o_pending_value(pending_v_r),
      .o_pending_index(pending_v_index_r),
      .o_next_valid   (next_value_valid_r),
      .o_step_value   (step_value_r)
  );

  // live theta reads and theta output
  ozk_solver_theta u_theta (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_idle          (state_r == ST_IDLE),
      .i_track_load    (state_r == ST_TRACK_LOAD),
      .i_out_read      (state_r == ST_OUT_READ),
      .i_position      (position_index),
      .o_theta_rd_req  (theta_rd_req),
      .o_theta_rd_index(theta_index_r),
      .i_theta_rd_gnt  (i_theta_rd_gnt),
      .i_theta_rd_valid(i_theta_rd_valid),
      .o_out_index     (o_out_index)
  );

  // outputs
  assign o_accept = state_r == ST_IDLE && i_start;
  assign o_idle = state_r == ST_IDLE;
  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_fail = fail_r;
  assign o_err = err_r;
  assign o_slot = slot_r;
  assign o_read_request = read_request;
  assign o_read_addr = read_addr;
  assign o_diagonal_write = diagonal_write;
  assign o_diagonal_addr = gram_element(step_r, step_r);
  assign o_diagonal_data = '{re: pivot, im: rsqrt_result};
  assign o_step = step_r;
  assign o_rsqrt_start = rsqrt_start;
  assign o_compare_valid = compare_valid;
  assign o_compare_value = compare_value;
  assign o_compare_limit = compare_limit;
  assign o_theta_rd_req = theta_rd_req;
  assign o_theta_rd_index = theta_index_r;
  assign o_out_issue = state_r == ST_OUT_READ && port_free;

`ifndef SYNTHESIS
  one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_fail));
  failure_coded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fail |-> o_err inside {ERR_PIVOT, ERR_CONDITION, ERR_NORM});
  rsqrt_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsqrt_start |-> rsqrt_ready);
  results_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid |-> busy_r);
`endif

endmodule
