module ozk_seq_decide
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic  i_start,
    input  fp32_t i_a,
    input  fp32_t i_b,
    input  fp32_t i_m,
    input  fp32_t i_c,
    input  fp32_t i_d,
    output logic  o_busy,
    output logic  o_done,
    output logic  o_pass
);

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_LEFT    = 3'd1,
    ST_RIGHT   = 3'd2,
    ST_WAIT    = 3'd3,
    ST_MARGIN  = 3'd4,
    ST_PRODUCT = 3'd5,
    ST_COMPARE = 3'd6
  } state_e;

  state_e state_r, state_nxt;
  fp32_t a_r, b_r, m_r, c_r, d_r;
  fp32_t left_r, right_r;
  logic left_seen_r;
  logic done_r, done_nxt;
  logic pass_r, pass_nxt;

  logic  mul_valid;
  fp32_t mul_a;
  fp32_t mul_b;
  logic  product_valid;
  fp32_t product;
  logic  compare_valid;
  logic  cmp_valid;
  logic  cmp_less;
  logic  cmp_equal;
  /* verilator lint_off UNUSEDSIGNAL */
  // less or equal is all the decision needs
  logic  cmp_greater;
  /* verilator lint_on UNUSEDSIGNAL */

  // one multiplier for a*b, c*d and then (a*b)*m
  always_comb begin
    state_nxt = state_r;
    done_nxt = 1'b0;
    pass_nxt = pass_r;
    mul_valid = 1'b0;
    mul_a = a_r;
    mul_b = b_r;
    compare_valid = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (i_start) state_nxt = ST_LEFT;
      end

      ST_LEFT: begin
        mul_valid = 1'b1;
        state_nxt = ST_RIGHT;
      end

      ST_RIGHT: begin
        mul_valid = 1'b1;
        mul_a = c_r;
        mul_b = d_r;
        state_nxt = ST_WAIT;
      end

      ST_WAIT: begin
        if (product_valid && left_seen_r) state_nxt = ST_MARGIN;
      end

      ST_MARGIN: begin
        mul_valid = 1'b1;
        mul_a = left_r;
        mul_b = m_r;
        state_nxt = ST_PRODUCT;
      end

      ST_PRODUCT: begin
        if (product_valid) begin
          compare_valid = 1'b1;
          state_nxt = ST_COMPARE;
        end
      end

      ST_COMPARE: begin
        if (cmp_valid) begin
          done_nxt  = 1'b1;
          pass_nxt  = cmp_less || cmp_equal;
          state_nxt = ST_IDLE;
        end
      end

      default: state_nxt = ST_IDLE;
    endcase
  end

  ozk_fp_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mul_valid),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_valid  (product_valid),
      .o_product(product)
  );

  ozk_fp_cmp u_cmp (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (compare_valid),
      .i_a      (product),
      .i_b      (right_r),
      .o_valid  (cmp_valid),
      .o_less   (cmp_less),
      .o_equal  (cmp_equal),
      .o_greater(cmp_greater)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      left_seen_r <= 1'b0;
      done_r <= 1'b0;
      pass_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= done_nxt;
      pass_r  <= pass_nxt;
      if (state_r == ST_IDLE) left_seen_r <= 1'b0;
      else if (state_r == ST_WAIT && product_valid) left_seen_r <= 1'b1;
    end
  end

  // products return in issue order, one a clock
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      a_r <= i_a;
      b_r <= i_b;
      m_r <= i_m;
      c_r <= i_c;
      d_r <= i_d;
    end
    if (state_r == ST_WAIT && product_valid && !left_seen_r) left_r <= product;
    if (state_r == ST_WAIT && product_valid && left_seen_r) right_r <= product;
  end

  assign o_busy = state_r != ST_IDLE;
  assign o_done = done_r;
  assign o_pass = pass_r;

`ifndef SYNTHESIS
  // low in the first clock out of reset, whose $past values predate the reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      past_valid_r && o_done |-> state_r == ST_IDLE && !$past(
      o_done
  ));
`endif

endmodule
