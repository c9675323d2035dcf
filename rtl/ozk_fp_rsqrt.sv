module ozk_fp_rsqrt
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  fp32_t i_data,
    output logic  o_ready,
    output logic  o_valid,
    output fp32_t o_data
);

  localparam int SEED_INDEX_W = 8;
  localparam int SEED_W = 8;
  localparam int NEWTON_W = $clog2(FP_RSQRT_STEPS + 1);
  localparam int SEED_EXP_BASE = 380;

  // Newton step y = y * (1.5 - (x/2) * (y * y)), one operation at a time
  typedef enum logic [1:0] {
    OP_SQUARE   = 2'd0,
    OP_SCALE    = 2'd1,
    OP_SUBTRACT = 2'd2,
    OP_UPDATE   = 2'd3
  } op_e;

  logic busy_r;
  logic start_r;
  op_e op_r;
  logic [NEWTON_W-1:0] step_r;
  fp32_t half_r;
  fp32_t estimate_r;

  logic accept;
  logic [SEED_W-1:0] seed;
  logic [FP_EXP_W:0] seed_exp;

  logic mul_valid;
  fp32_t mul_a;
  fp32_t mul_b;
  logic product_valid;
  fp32_t product;
  logic add_valid;
  logic sum_valid;
  fp32_t sum;
  logic finish;

  assign accept  = i_valid && !busy_r;
  assign o_ready = !busy_r;

  // seed
  ozk_fp_rsqrt_seed u_seed (
      .i_index(i_data[23:23-SEED_INDEX_W+1]),
      .o_seed (seed)
  );

  assign seed_exp = (FP_EXP_W + 1)'(SEED_EXP_BASE) - {1'b0, i_data[30:23]};

  always_ff @(posedge i_clk) begin
    if (accept) begin
      estimate_r <= {1'b0, FP_EXP_W'(seed_exp >> 1), seed, (FP_FRAC_W - SEED_W)'(0)};
      half_r <= fp_ldexp(i_data, -(FP_EXP_W + 1)'(1));
    end else if (product_valid && op_r == OP_UPDATE) begin
      estimate_r <= product;
    end
  end

  // operation sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      start_r <= 1'b0;
      op_r <= OP_SQUARE;
      step_r <= '0;
    end else begin
      start_r <= accept;
      if (accept) begin
        busy_r <= 1'b1;
        op_r   <= OP_SQUARE;
        step_r <= '0;
      end else if (product_valid) begin
        case (op_r)
          OP_SQUARE: op_r <= OP_SCALE;
          OP_SCALE:  op_r <= OP_SUBTRACT;
          OP_UPDATE: begin
            op_r   <= OP_SQUARE;
            step_r <= step_r + 1'b1;
            if (finish) busy_r <= 1'b0;
          end
          default:   ;
        endcase
      end else if (sum_valid) begin
        op_r <= OP_UPDATE;
      end
    end
  end

  assign finish = step_r == NEWTON_W'(FP_RSQRT_STEPS - 1);

  // multiplier operands
  always_comb begin
    mul_valid = 1'b0;
    mul_a = estimate_r;
    mul_b = estimate_r;
    if (start_r) begin
      mul_valid = 1'b1;
    end else if (product_valid) begin
      case (op_r)
        OP_SQUARE: begin
          mul_valid = 1'b1;
          mul_a = half_r;
          mul_b = product;
        end
        OP_UPDATE: begin
          mul_valid = !finish;
          mul_a = product;
          mul_b = product;
        end
        default: ;
      endcase
    end else if (sum_valid) begin
      mul_valid = 1'b1;
      mul_b = sum;
    end
  end

  assign add_valid = product_valid && op_r == OP_SCALE;

  ozk_fp_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mul_valid),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_valid  (product_valid),
      .o_product(product)
  );

  ozk_fp_add u_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(add_valid),
      .i_a    (FP_THREE_HALVES),
      .i_b    (fp_negate(product)),
      .o_valid(sum_valid),
      .o_sum  (sum)
  );

  // result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= product_valid && op_r == OP_UPDATE && finish;
    end
  end

  always_ff @(posedge i_clk) begin
    if (product_valid && op_r == OP_UPDATE && finish) begin
      o_data <= product;
    end
  end

`ifndef SYNTHESIS
  positive_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !i_data[31] && !fp_is_zero(
      i_data
  ));
  fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> ##FP_RSQRT_LATENCY o_valid);
  no_request_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy_r);
`endif

endmodule
