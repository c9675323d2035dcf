module ozk_solver_seq_factor
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
  import ozk_solver_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  solver_state_e                         i_state,
    input  solver_plan_t                          i_plan,
    input  logic                                  i_start,
    input  fp32_t                                 i_loading,
    input  logic          [          COEFF_W-1:0] i_step,
    input  logic          [SOLVER_POSITION_W-1:0] i_position,
    input  logic          [SOLVER_POSITION_W-1:0] i_term,
    input  logic          [     SOLVER_GAP_W-1:0] i_gap,
    input  logic          [SOLVER_POSITION_W-1:0] i_results,
    input  logic                                  i_port_free,
    input  logic                                  i_result_valid,
    input  solver_tag_e                           i_result_tag,
    input  fp32_t                                 i_result_re,
    input  fp32_t                                 i_delta,
    input  fp32_t                                 i_pivot_max,
    input  logic          [          COEFF_W-1:0] i_pivot_min_index,
    input  fp32_t                                 i_rsqrt_result,
    input  fp32_t         [           COEFFS-1:0] i_recip,
    input  logic                                  i_rsqrt_done,
    input  logic                                  i_compare_done,
    input  logic                                  i_compare_greater,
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
  fp32_t loading;

  assign state_r = i_state;
  assign step_r = i_step;
  assign position_r = i_position;
  assign gap_r = i_gap;
  assign position_index = position_r[INDEX_W-1:0];
  assign port_free = i_port_free;
  assign result_valid = i_result_valid;
  assign result_tag = i_result_tag;
  assign result_re = i_result_re;
  assign loading = i_loading;

  logic [POSITION_W-1:0] term_r;
  logic [POSITION_W-1:0] results_r;
  fp32_t delta;
  fp32_t pivot_max;
  logic [INDEX_W-1:0] pivot_min_index;
  fp32_t rsqrt_result;
  fp32_t [COEFFS-1:0] recip;
  logic rsqrt_done;
  logic compare_done;
  logic compare_greater;
  logic [POSITION_W-1:0] row_size;
  logic [POSITION_W-1:0] round_size;

  assign term_r = i_term;
  assign results_r = i_results;
  assign delta = i_delta;
  assign pivot_max = i_pivot_max;
  assign pivot_min_index = i_pivot_min_index;
  assign rsqrt_result = i_rsqrt_result;
  assign recip = i_recip;
  assign rsqrt_done = i_rsqrt_done;
  assign compare_done = i_compare_done;
  assign compare_greater = i_compare_greater;

  assign row_size = POSITION_W'(COEFFS) - POSITION_W'(step_r);
  assign round_size = row_size > POSITION_W'(FP_CMAC_ACC_GAP) ? row_size :
      POSITION_W'(FP_CMAC_ACC_GAP);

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
          slot_nxt.a_value = real_value(result_re);
          slot_nxt.b_value = real_value(loading);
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
          slot_nxt.a_value = real_value(result_re);
          slot_nxt.b_value = real_value(recip[pivot_min_index]);
        end
        if (result_valid && result_tag == TAG_COND) begin
          compare_valid = 1'b1;
          compare_value = result_re;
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

      default: ;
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
    o_plan.compare_valid && !i_plan.compare_valid |-> result_valid && result_tag == TAG_COND);
  // verilog_format: on
`endif

endmodule
