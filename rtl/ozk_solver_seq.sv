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
  localparam int LAST = COEFFS - 1;
  localparam int POSITION_W = COEFF_W + 2;
  localparam int GAP_W = $clog2(FP_CMAC_ACC_GAP + 1);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_TRACE,
    ST_TRACE_WAIT,
    ST_LOADING_WAIT,
    ST_ROW,
    ST_ROW_DRAIN,
    ST_PIVOT,
    ST_DIAGONAL,
    ST_SCALE,
    ST_SCALE_WAIT,
    ST_COND_WAIT,
    ST_COND_CHECK,
    ST_FORWARD_INIT,
    ST_FORWARD_STEP,
    ST_FORWARD_UPDATE,
    ST_BACK_INIT,
    ST_BACK_STEP,
    ST_BACK_UPDATE,
    ST_TRACK_LOAD,
    ST_TRACK_UPDATE,
    ST_TRACK_WAIT,
    ST_NORM,
    ST_NORM_TERM,
    ST_NORM_WAIT,
    ST_NORM_CHECK,
    ST_OUT_READ,
    ST_OUT_WRITE,
    ST_DONE,
    ST_FAIL
  } state_e;

  // latched job
  solve_mode_e mode_r;
  solver_cfg_t cfg_r;

  // control
  state_e state_r;
  state_e state_nxt;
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

  logic [POSITION_W-1:0] row_size;
  logic [POSITION_W-1:0] round_size;
  logic [INDEX_W-1:0] position_index;

  assign row_size = POSITION_W'(COEFFS) - POSITION_W'(step_r);
  assign round_size = row_size > POSITION_W'(FP_CMAC_ACC_GAP) ? row_size :
      POSITION_W'(FP_CMAC_ACC_GAP);
  assign position_index = position_r[INDEX_W-1:0];
  assign back_phase = state_r inside {ST_BACK_INIT, ST_BACK_STEP, ST_BACK_UPDATE};
  assign port_free = !i_write_request;

  // schedule
  always_comb begin
    state_nxt = state_r;
    step_nxt = step_r;
    position_nxt = position_r;
    term_nxt = term_r;
    gap_nxt = gap_r == '0 ? '0 : gap_r - 1'b1;
    slot_nxt = IDLE_SLOT;
    read_request = 1'b0;
    read_addr = '0;
    diagonal_write = 1'b0;
    scale_issue = 1'b0;
    compare_valid = 1'b0;
    compare_value = result.re;
    compare_limit = cfg_r.cond_limit;
    fail_nxt = 1'b0;
    fail_code_nxt = ERR_NONE;

    // pending y or x scale, ahead of any update term
    if (pending_v_r_valid) begin
      scale_issue = 1'b1;
      slot_nxt.valid = 1'b1;
      slot_nxt.last = 1'b1;
      slot_nxt.b_source = B_VALUE;
      slot_nxt.index = pending_v_index_r;
      slot_nxt.tag = back_phase ? TAG_BACK_X : TAG_FORWARD_Y;
      slot_nxt.a_value = pending_v_r;
      slot_nxt.b_value = real_value(recip[pending_v_index_r]);
    end

    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_TRACE;
          position_nxt = '0;
          gap_nxt = '0;
        end
      end

      // trace, one accumulator, terms spaced by the accumulate gap
      ST_TRACE: begin
        if (gap_r == '0) begin
          read_request = 1'b1;
          read_addr = gram_element(position_index, position_index);
          if (port_free) begin
            slot_nxt.valid = 1'b1;
            slot_nxt.read = 1'b1;
            slot_nxt.first = position_r == '0;
            slot_nxt.last = position_r == POSITION_W'(LAST);
            slot_nxt.tag = TAG_TRACE;
            gap_nxt = GAP_W'(FP_CMAC_ACC_GAP - 1);
            position_nxt = position_r + 1'b1;
            if (position_r == POSITION_W'(LAST)) state_nxt = ST_TRACE_WAIT;
          end
        end
      end

      ST_TRACE_WAIT: begin
        if (result_valid && result_tag == TAG_TRACE) begin
          slot_nxt.valid = 1'b1;
          slot_nxt.last = 1'b1;
          slot_nxt.b_source = B_VALUE;
          slot_nxt.tag = TAG_LOADING;
          slot_nxt.a_value = real_value(result.re);
          slot_nxt.b_value = real_value(cfg_r.loading);
          state_nxt = ST_LOADING_WAIT;
        end
      end

      ST_LOADING_WAIT: begin
        if (result_valid && result_tag == TAG_LOADING) begin
          state_nxt = ST_ROW;
          step_nxt = '0;
          term_nxt = '0;
          position_nxt = '0;
        end
      end

      // row of U: every output gets one term per round, init term first
      ST_ROW: begin
        if (position_r < POSITION_W'(COEFFS)) begin
          read_request   = 1'b1;
          slot_nxt.valid = 1'b1;
          slot_nxt.read  = 1'b1;
          slot_nxt.index = position_index;
          slot_nxt.tag   = TAG_ROW;
          slot_nxt.last  = term_r == POSITION_W'(step_r);
          if (term_r == '0) begin
            read_addr = gram_element(step_r, position_index);
            slot_nxt.first = 1'b1;
            slot_nxt.b_source = B_ONE;
            slot_nxt.c = position_index == step_r ? real_value(delta) : COMPLEX_ZERO;
          end else begin
            read_addr = gram_element(INDEX_W'(term_r - 1'b1), position_index);
            slot_nxt.first = 1'b0;
            slot_nxt.conj_b = 1'b1;
            slot_nxt.negate = 1'b1;
            slot_nxt.hold_b = position_index == step_r;
            slot_nxt.b_source = position_index == step_r ? B_RAM : B_HELD;
          end
          if (!port_free) slot_nxt = IDLE_SLOT;
        end
        if (port_free || position_r >= POSITION_W'(COEFFS)) begin
          if (position_r + 1'b1 == POSITION_W'(step_r) + round_size) begin
            position_nxt = POSITION_W'(step_r);
            term_nxt = term_r + 1'b1;
            if (term_r == POSITION_W'(step_r)) state_nxt = ST_ROW_DRAIN;
          end else begin
            position_nxt = position_r + 1'b1;
          end
        end
      end

      ST_ROW_DRAIN: begin
        if (results_r == row_size) state_nxt = ST_PIVOT;
      end

      ST_PIVOT: begin
        if (rsqrt_done) state_nxt = ST_DIAGONAL;
      end

      ST_DIAGONAL: begin
        diagonal_write = 1'b1;
        position_nxt = POSITION_W'(step_r) + 1'b1;
        state_nxt = step_r == INDEX_W'(LAST) ? ST_COND_WAIT : ST_SCALE;
        if (step_r == INDEX_W'(LAST)) begin
          slot_nxt.valid = 1'b1;
          slot_nxt.last = 1'b1;
          slot_nxt.b_source = B_VALUE;
          slot_nxt.tag = TAG_COND_PARTIAL;
          slot_nxt.a_value = real_value(pivot_max);
          slot_nxt.b_value =
              real_value(pivot_min_index == step_r ? rsqrt_result : recip[pivot_min_index]);
        end
      end

      ST_SCALE: begin
        read_request = 1'b1;
        read_addr = gram_element(step_r, position_index);
        if (port_free) begin
          slot_nxt.valid = 1'b1;
          slot_nxt.read = 1'b1;
          slot_nxt.last = 1'b1;
          slot_nxt.b_source = B_VALUE;
          slot_nxt.index = position_index;
          slot_nxt.tag = TAG_SCALE;
          slot_nxt.b_value = real_value(recip[step_r]);
          position_nxt = position_r + 1'b1;
          if (position_r == POSITION_W'(LAST)) state_nxt = ST_SCALE_WAIT;
        end
      end

      ST_SCALE_WAIT: begin
        if (results_r == row_size - 1'b1) begin
          state_nxt = ST_ROW;
          step_nxt = step_r + 1'b1;
          term_nxt = '0;
          position_nxt = POSITION_W'(step_r) + 1'b1;
        end
      end

      // condition estimate (d_max * r) * r with r = rsqrt(d_min)
      ST_COND_WAIT: begin
        if (result_valid && result_tag == TAG_COND_PARTIAL) begin
          slot_nxt.valid = 1'b1;
          slot_nxt.last = 1'b1;
          slot_nxt.b_source = B_VALUE;
          slot_nxt.tag = TAG_COND;
          slot_nxt.a_value = real_value(result.re);
          slot_nxt.b_value = real_value(recip[pivot_min_index]);
        end
        if (result_valid && result_tag == TAG_COND) begin
          compare_valid = 1'b1;
          compare_value = result.re;
          state_nxt = ST_COND_CHECK;
        end
      end

      ST_COND_CHECK: begin
        if (compare_done) begin
          if (compare_greater) begin
            fail_nxt = 1'b1;
            fail_code_nxt = ERR_CONDITION;
            state_nxt = ST_FAIL;
          end else begin
            state_nxt = ST_FORWARD_INIT;
            position_nxt = '0;
          end
        end
      end

      // forward substitution, v_i starts at b_i
      ST_FORWARD_INIT, ST_BACK_INIT: begin
        if (!scale_issue) begin
          read_request = 1'b1;
          read_addr = GRAM_RHS_BASE + GRAM_ADDR_W'(position_index);
          if (port_free) begin
            slot_nxt.valid = 1'b1;
            slot_nxt.read = 1'b1;
            slot_nxt.index = position_index;
            slot_nxt.tag = state_r == ST_FORWARD_INIT ? TAG_FORWARD_V : TAG_BACK_V;
            slot_nxt.last = state_r == ST_FORWARD_INIT ? position_index == '0 :
                position_index == INDEX_W'(LAST);
            position_nxt = position_r + 1'b1;
            if (position_r == POSITION_W'(LAST)) begin
              state_nxt = state_r == ST_FORWARD_INIT ? ST_FORWARD_STEP : ST_BACK_STEP;
              step_nxt  = state_r == ST_FORWARD_INIT ? '0 : INDEX_W'(LAST);
            end
          end
        end
      end

      ST_FORWARD_STEP: begin
        if (next_value_valid_r) begin
          if (step_r == INDEX_W'(LAST)) begin
            state_nxt = ST_BACK_INIT;
            position_nxt = '0;
          end else begin
            state_nxt = ST_FORWARD_UPDATE;
            position_nxt = POSITION_W'(step_r) + 1'b1;
          end
        end
      end

      // v_i -= conj(U[k][i]) * y_k for i > k
      ST_FORWARD_UPDATE: begin
        if (!scale_issue) begin
          read_request = 1'b1;
          read_addr = gram_element(step_r, position_index);
          if (port_free) begin
            slot_nxt.valid = 1'b1;
            slot_nxt.read = 1'b1;
            slot_nxt.first = 1'b0;
            slot_nxt.last = position_index == step_r + 1'b1;
            slot_nxt.conj_a = 1'b1;
            slot_nxt.negate = 1'b1;
            slot_nxt.b_source = B_VALUE;
            slot_nxt.b_value = step_value_r;
            slot_nxt.index = position_index;
            slot_nxt.tag = TAG_FORWARD_V;
            position_nxt = position_r + 1'b1;
            if (position_r == POSITION_W'(LAST)) begin
              state_nxt = ST_FORWARD_STEP;
              step_nxt  = step_r + 1'b1;
            end
          end
        end
      end

      ST_BACK_STEP: begin
        if (next_value_valid_r) begin
          if (step_r == '0) begin
            state_nxt = mode_r == SOLVE_TRACK ? ST_TRACK_LOAD : ST_NORM;
            position_nxt = '0;
            gap_nxt = '0;
          end else begin
            state_nxt = ST_BACK_UPDATE;
            position_nxt = POSITION_W'(step_r) - 1'b1;
          end
        end
      end

      // v_i -= U[i][k] * x_k for i < k
      ST_BACK_UPDATE: begin
        if (!scale_issue) begin
          read_request = 1'b1;
          read_addr = gram_element(position_index, step_r);
          if (port_free) begin
            slot_nxt.valid = 1'b1;
            slot_nxt.read = 1'b1;
            slot_nxt.first = 1'b0;
            slot_nxt.last = position_index == step_r - 1'b1;
            slot_nxt.negate = 1'b1;
            slot_nxt.b_source = B_VALUE;
            slot_nxt.b_value = step_value_r;
            slot_nxt.index = position_index;
            slot_nxt.tag = TAG_BACK_V;
            position_nxt = position_r - 1'b1;
            if (position_r == '0) begin
              state_nxt = ST_BACK_STEP;
              step_nxt  = step_r - 1'b1;
            end
          end
        end
      end

      // live theta into the accumulators
      ST_TRACK_LOAD: begin
        if (i_theta_rd_valid) begin
          slot_nxt.valid = 1'b1;
          slot_nxt.index = theta_index_r;
          slot_nxt.c = i_theta_rd_data;
          if (theta_index_r == COEFF_W'(LAST)) begin
            state_nxt = ST_TRACK_UPDATE;
            position_nxt = '0;
          end
        end
      end

      // theta_live + delta_theta * mu
      ST_TRACK_UPDATE: begin
        read_request = 1'b1;
        read_addr = GRAM_RHS_BASE + GRAM_ADDR_W'(position_index);
        if (port_free) begin
          slot_nxt.valid = 1'b1;
          slot_nxt.read = 1'b1;
          slot_nxt.first = 1'b0;
          slot_nxt.last = 1'b1;
          slot_nxt.b_source = B_VALUE;
          slot_nxt.b_value = real_value(cfg_r.mu);
          slot_nxt.index = position_index;
          slot_nxt.tag = TAG_TRACK;
          position_nxt = position_r + 1'b1;
          if (position_r == POSITION_W'(LAST)) state_nxt = ST_TRACK_WAIT;
        end
      end

      ST_TRACK_WAIT: begin
        if (results_r == POSITION_W'(COEFFS)) begin
          state_nxt = ST_NORM;
          position_nxt = '0;
          gap_nxt = '0;
        end
      end

      // sum of |theta_j * 2^-s_j|^2 in index order
      ST_NORM: begin
        if (gap_r == '0) begin
          read_request = 1'b1;
          read_addr = GRAM_RHS_BASE + GRAM_ADDR_W'(position_index);
          if (port_free) begin
            slot_nxt.read = 1'b1;
            slot_nxt.hold_b = 1'b1;
            slot_nxt.balance = 1'b1;
            slot_nxt.index = position_index;
            gap_nxt = GAP_W'(FP_CMAC_ACC_GAP - 1);
            state_nxt = ST_NORM_TERM;
          end
        end
      end

      // both operands from the held balanced word
      ST_NORM_TERM: begin
        slot_nxt.valid = 1'b1;
        slot_nxt.held_a = 1'b1;
        slot_nxt.b_source = B_HELD;
        slot_nxt.conj_b = 1'b1;
        slot_nxt.first = position_r == '0;
        slot_nxt.last = position_r == POSITION_W'(LAST);
        slot_nxt.tag = TAG_NORM;
        position_nxt = position_r + 1'b1;
        state_nxt = position_r == POSITION_W'(LAST) ? ST_NORM_WAIT : ST_NORM;
      end

      ST_NORM_WAIT: begin
        if (result_valid && result_tag == TAG_NORM) begin
          compare_valid = 1'b1;
          compare_value = result.re;
          compare_limit = cfg_r.norm_limit;
          state_nxt = ST_NORM_CHECK;
        end
      end

      ST_NORM_CHECK: begin
        if (compare_done) begin
          if (compare_greater) begin
            fail_nxt = 1'b1;
            fail_code_nxt = ERR_NORM;
            state_nxt = ST_FAIL;
          end else begin
            state_nxt = ST_OUT_READ;
            position_nxt = '0;
          end
        end
      end

      // theta out, one word per grant
      ST_OUT_READ: begin
        read_request = 1'b1;
        read_addr = GRAM_RHS_BASE + GRAM_ADDR_W'(position_index);
        if (port_free) state_nxt = ST_OUT_WRITE;
      end

      ST_OUT_WRITE: begin
        if (i_theta_wr_valid && i_theta_wr_gnt) begin
          position_nxt = position_r + 1'b1;
          state_nxt = position_r == POSITION_W'(LAST) ? ST_DONE : ST_OUT_READ;
        end
      end

      ST_DONE: state_nxt = ST_IDLE;

      ST_FAIL: begin
        if (!mac_active && rsqrt_ready) state_nxt = ST_IDLE;
      end

      default: state_nxt = ST_IDLE;
    endcase

    // The pivot can come out while the last round is still issuing.
    if (pivot_fail) begin
      fail_nxt = 1'b1;
      fail_code_nxt = ERR_PIVOT;
      state_nxt = ST_FAIL;
      slot_nxt = IDLE_SLOT;
    end
  end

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
