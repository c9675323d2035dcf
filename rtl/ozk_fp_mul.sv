module ozk_fp_mul
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  fp32_t i_a,
    input  fp32_t i_b,
    output logic  o_valid,
    output fp32_t o_product
);

  // the 24x24 mantissa product is split into two 24x12 halves
  localparam int HALF_W = FP_MAN_W / 2;
  localparam int PART_W = FP_MAN_W + HALF_W;
  localparam int MAN_PRODUCT_W = 2 * FP_MAN_W;
  localparam int LOW_SUM_W = PART_W / 2;
  localparam int HIGH_SUM_W = MAN_PRODUCT_W - HALF_W - LOW_SUM_W;

  logic [FP_MUL_LATENCY-1:0] valid_r;

  // stage 1: exponent and low partial product
  logic [FP_MAN_W-1:0] a_man;
  logic [FP_MAN_W-1:0] b_man;

  logic s1_sign;
  logic s1_zero;
  wide_exp_t s1_exp;
  logic [FP_MAN_W-1:0] s1_a_man;
  logic [HALF_W-1:0] s1_b_high;
  logic [PART_W-1:0] s1_low;

  assign a_man = {1'b1, i_a[22:0]};
  assign b_man = {1'b1, i_b[22:0]};

  always_ff @(posedge i_clk) begin
    s1_sign <= i_a[31] ^ i_b[31];
    s1_zero <= fp_is_zero(i_a) | fp_is_zero(i_b);
    s1_exp <= wide_exp_t'({1'b0, i_a[30:23]}) + wide_exp_t'({1'b0, i_b[30:23]}) - wide_exp_t'(FP_BIAS);
    s1_a_man <= a_man;
    s1_b_high <= b_man[FP_MAN_W-1:HALF_W];
    s1_low <= a_man * b_man[HALF_W-1:0];
  end

  // stage 2: high partial product
  logic s2_sign;
  logic s2_zero;
  wide_exp_t s2_exp;
  logic [PART_W-1:0] s2_low;
  logic [PART_W-1:0] s2_high;

  always_ff @(posedge i_clk) begin
    s2_sign <= s1_sign;
    s2_zero <= s1_zero;
    s2_exp  <= s1_exp;
    s2_low  <= s1_low;
    s2_high <= s1_a_man * s1_b_high;
  end

  // stage 3: lower half of the partial product sum
  logic s3_sign;
  logic s3_zero;
  wide_exp_t s3_exp;
  logic [LOW_SUM_W:0] s3_sum_low;
  logic [PART_W-LOW_SUM_W-1:0] s3_high_top;
  logic [PART_W-HALF_W-LOW_SUM_W-1:0] s3_low_top;
  logic [HALF_W-1:0] s3_low_bits;

  always_ff @(posedge i_clk) begin
    s3_sign <= s2_sign;
    s3_zero <= s2_zero;
    s3_exp <= s2_exp;
    s3_sum_low <= {1'b0, s2_high[LOW_SUM_W-1:0]} + {1'b0, s2_low[HALF_W+:LOW_SUM_W]};
    s3_high_top <= s2_high[PART_W-1:LOW_SUM_W];
    s3_low_top <= s2_low[PART_W-1:HALF_W+LOW_SUM_W];
    s3_low_bits <= s2_low[HALF_W-1:0];
  end

  // stage 4: upper half of the sum
  logic s4_sign;
  logic s4_zero;
  wide_exp_t s4_exp;
  logic [MAN_PRODUCT_W-1:0] s4_product;

  always_ff @(posedge i_clk) begin
    s4_sign <= s3_sign;
    s4_zero <= s3_zero;
    s4_exp <= s3_exp;
    s4_product <= {
      s3_high_top + HIGH_SUM_W'(s3_low_top) + HIGH_SUM_W'(s3_sum_low[LOW_SUM_W]),
      s3_sum_low[LOW_SUM_W-1:0],
      s3_low_bits
    };
  end

  // stage 5: normalize and round to nearest even
  logic top;
  logic [FP_MAN_W-1:0] mantissa;
  logic guard;
  logic sticky;
  logic round_up;

  logic s5_sign;
  logic s5_zero;
  wide_exp_t s5_exp;
  logic s5_top;
  logic [FP_MAN_W:0] s5_rounded;

  assign top = s4_product[MAN_PRODUCT_W-1];
  assign mantissa = top ? s4_product[MAN_PRODUCT_W-1-:FP_MAN_W] : s4_product[MAN_PRODUCT_W-2-:FP_MAN_W];
  assign guard = top ? s4_product[FP_MAN_W-1] : s4_product[FP_MAN_W-2];
  assign sticky = top ? |s4_product[FP_MAN_W-2:0] : |s4_product[FP_MAN_W-3:0];
  assign round_up = guard & (sticky | mantissa[0]);

  always_ff @(posedge i_clk) begin
    s5_sign <= s4_sign;
    s5_zero <= s4_zero;
    s5_exp <= s4_exp;
    s5_top <= top;
    s5_rounded <= {1'b0, mantissa} + (FP_MAN_W + 1)'(round_up);
  end

  // stage 6: exponent and pack
  wide_exp_t exponent;
  logic [FP_FRAC_W-1:0] fraction;

  assign exponent = s5_exp + wide_exp_t'(s5_top) + wide_exp_t'(s5_rounded[FP_MAN_W]);
  assign fraction = s5_rounded[FP_MAN_W] ? s5_rounded[FP_FRAC_W:1] : s5_rounded[FP_FRAC_W-1:0];

  always_ff @(posedge i_clk) begin
    o_product <= s5_zero ? {s5_sign, 31'd0} : fp_pack(s5_sign, exponent, fraction);
  end

  // valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FP_MUL_LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[FP_MUL_LATENCY-1];

`ifndef SYNTHESIS
  product_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_product));
`endif

endmodule
