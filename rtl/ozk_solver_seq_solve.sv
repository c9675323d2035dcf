module ozk_solver_seq_solve
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
  import ozk_solver_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  solver_state_e                         i_state,
    input  solver_plan_t                          i_plan,
    input  solve_mode_e                           i_mode,
    input  fp32_t                                 i_mu,
    input  fp32_t                                 i_norm_limit,
    input  logic          [          COEFF_W-1:0] i_step,
    input  logic          [SOLVER_POSITION_W-1:0] i_position,
    input  logic          [     SOLVER_GAP_W-1:0] i_gap,
    input  logic          [SOLVER_POSITION_W-1:0] i_results,
    input  logic                                  i_port_free,
    input  logic                                  i_scale_issue,
    input  logic                                  i_result_valid,
    input  solver_tag_e                           i_result_tag,
    input  fp32_t                                 i_result_re,
    input  logic                                  i_next_value_valid,
    input  cfp32_t                                i_step_value,
    input  logic                                  i_compare_done,
    input  logic                                  i_compare_greater,
    input  logic                                  i_theta_rd_valid,
    input  cfp32_t                                i_theta_rd_data,
    input  logic          [          COEFF_W-1:0] i_theta_index,
    input  logic                                  i_theta_wr_valid,
    input  logic                                  i_theta_wr_gnt,
    input  logic                                  i_mac_active,
    input  logic                                  i_rsqrt_ready,
    output solver_plan_t                          o_plan
);

  localparam int INDEX_W = COEFF_W;
  localparam int LAST = COEFFS - 1;
  localparam int POSITION_W = SOLVER_POSITION_W;
  localparam int GAP_W = SOLVER_GAP_W;

  solver_state_e state_r;
  solver_state_e state_nxt;
  logic [INDEX_W-1:0] step_r;
  logic [INDEX_W-1:0] step_nxt;
  logic [POSITION_W-1:0] position_r;
  logic [POSITION_W-1:0] position_nxt;
  logic [POSITION_W-1:0] term_nxt;
  logic [GAP_W-1:0] gap_r;
  logic [GAP_W-1:0] gap_nxt;
  solver_slot_t slot_nxt;
  logic read_request;
  logic [GRAM_ADDR_W-1:0] read_addr;
  logic diagonal_write;
  logic compare_valid;
  fp32_t compare_value;
  fp32_t compare_limit;
  logic fail_nxt;
  err_e fail_code_nxt;
  logic [INDEX_W-1:0] position_index;
  logic port_free;
  logic result_valid;
  solver_tag_e result_tag;
  fp32_t result_re;
  fp32_t mu;
  fp32_t norm_limit;

  assign state_r = i_state;
  assign step_r = i_step;
  assign position_r = i_position;
  assign gap_r = i_gap;
  assign position_index = position_r[INDEX_W-1:0];
  assign port_free = i_port_free;
  assign result_valid = i_result_valid;
  assign result_tag = i_result_tag;
  assign result_re = i_result_re;
  assign mu = i_mu;
  assign norm_limit = i_norm_limit;

  solve_mode_e mode_r;
  logic [POSITION_W-1:0] results_r;
  logic scale_issue;
  logic next_value_valid_r;
  cfp32_t step_value_r;
  logic compare_done;
  logic compare_greater;
  logic [COEFF_W-1:0] theta_index_r;
  logic mac_active;
  logic rsqrt_ready;

  assign mode_r = i_mode;
  assign results_r = i_results;
  assign scale_issue = i_scale_issue;
  assign next_value_valid_r = i_next_value_valid;
  assign step_value_r = i_step_value;
  assign compare_done = i_compare_done;
  assign compare_greater = i_compare_greater;
  assign theta_index_r = i_theta_index;
  assign mac_active = i_mac_active;
  assign rsqrt_ready = i_rsqrt_ready;

  always_comb begin
    state_nxt = i_plan.state;
    step_nxt = i_plan.step;
    position_nxt = i_plan.position;
    term_nxt = i_plan.term;
    gap_nxt = i_plan.gap;
    slot_nxt = i_plan.slot;
    read_request = i_plan.read_request;
    read_addr = i_plan.read_addr;
    diagonal_write = i_plan.diagonal_write;
    compare_valid = i_plan.compare_valid;
    compare_value = i_plan.compare_value;
    compare_limit = i_plan.compare_limit;
    fail_nxt = i_plan.fail;
    fail_code_nxt = i_plan.fail_code;

    case (state_r)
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
          slot_nxt.b_value = real_value(mu);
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
          compare_value = result_re;
          compare_limit = norm_limit;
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
  end

  always_comb begin
    o_plan.state = state_nxt;
    o_plan.step = step_nxt;
    o_plan.position = position_nxt;
    o_plan.term = term_nxt;
    o_plan.gap = gap_nxt;
    o_plan.slot = slot_nxt;
    o_plan.read_request = read_request;
    o_plan.read_addr = read_addr;
    o_plan.diagonal_write = diagonal_write;
    o_plan.compare_valid = compare_valid;
    o_plan.compare_value = compare_value;
    o_plan.compare_limit = compare_limit;
    o_plan.fail = fail_nxt;
    o_plan.fail_code = fail_code_nxt;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_read_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_plan.slot.read |-> o_plan.read_request);

  a_compare_on_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_plan.compare_valid && !i_plan.compare_valid |-> result_valid && result_tag == TAG_NORM);

  a_output_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_state == ST_OUT_WRITE && o_plan.state != ST_OUT_WRITE |-> i_theta_wr_valid && i_theta_wr_gnt);
  // verilog_format: on
`endif

endmodule
