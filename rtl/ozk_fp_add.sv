module ozk_fp_add
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  fp32_t i_a,
    input  fp32_t i_b,
    output logic  o_valid,
    output fp32_t o_sum
);

  // mantissa with guard, round and sticky bits
  localparam int EXT_W = FP_MAN_W + 3;
  localparam int SUM_W = EXT_W + 1;
  localparam int SHIFT_W = 5;
  localparam int LZ_W = 5;
  localparam int ALIGN_W = FP_MAN_W + 32;

  logic [FP_ADD_LATENCY-1:0] valid_r;

  // stage 1: order by magnitude
  logic a_zero;
  logic b_zero;
  logic [30:0] a_magnitude;
  logic [30:0] b_magnitude;
  logic a_larger;
  logic [FP_EXP_W-1:0] a_minus_b;
  logic [FP_EXP_W-1:0] b_minus_a;
  logic [FP_MAN_W-1:0] a_man;
  logic [FP_MAN_W-1:0] b_man;

  logic s1_sign_big;
  logic s1_sign_small;
  logic [FP_EXP_W-1:0] s1_exp;
  logic [FP_MAN_W-1:0] s1_man_big;
  logic [FP_MAN_W-1:0] s1_man_small;
  logic [FP_EXP_W-1:0] s1_shift;

  assign a_zero = fp_is_zero(i_a);
  assign b_zero = fp_is_zero(i_b);
  assign a_magnitude = a_zero ? '0 : i_a[30:0];
  assign b_magnitude = b_zero ? '0 : i_b[30:0];
  assign a_larger = a_magnitude >= b_magnitude;
  assign a_minus_b = i_a[30:23] - i_b[30:23];
  assign b_minus_a = i_b[30:23] - i_a[30:23];
  assign a_man = a_zero ? '0 : {1'b1, i_a[22:0]};
  assign b_man = b_zero ? '0 : {1'b1, i_b[22:0]};

  always_ff @(posedge i_clk) begin
    s1_sign_big <= a_larger ? i_a[31] : i_b[31];
    s1_sign_small <= a_larger ? i_b[31] : i_a[31];
    s1_exp <= a_larger ? i_a[30:23] : i_b[30:23];
    s1_man_big <= a_larger ? a_man : b_man;
    s1_man_small <= a_larger ? b_man : a_man;
    s1_shift <= a_larger ? a_minus_b : b_minus_a;
  end

  // stage 2: align the smaller operand
  logic [SHIFT_W-1:0] shift;
  logic [ALIGN_W-1:0] aligned;

  logic s2_sign;
  logic s2_sign_small;
  logic [FP_EXP_W-1:0] s2_exp;
  logic [EXT_W-1:0] s2_big;
  logic [EXT_W-1:0] s2_small;

  assign shift   = s1_shift > FP_EXP_W'(31) ? SHIFT_W'(31) : s1_shift[SHIFT_W-1:0];
  assign aligned = {s1_man_small, 32'd0} >> shift;

  always_ff @(posedge i_clk) begin
    s2_sign <= s1_sign_big;
    s2_sign_small <= s1_sign_small;
    s2_exp <= s1_exp;
    s2_big <= {s1_man_big, 3'd0};
    s2_small <= {aligned[ALIGN_W-1-:EXT_W-1], |aligned[ALIGN_W-EXT_W:0]};
  end

  // stage 3: add or subtract magnitudes
  logic s3_sign;
  logic s3_zero_sign;
  logic [FP_EXP_W-1:0] s3_exp;
  logic [SUM_W-1:0] s3_sum;

  always_ff @(posedge i_clk) begin
    s3_sign <= s2_sign;
    s3_zero_sign <= s2_sign & s2_sign_small;
    s3_exp <= s2_exp;
    if (s2_sign != s2_sign_small) begin
      s3_sum <= {1'b0, s2_big} - {1'b0, s2_small};
    end else begin
      s3_sum <= {1'b0, s2_big} + {1'b0, s2_small};
    end
  end

  // stage 4: leading zeros
  logic [LZ_W-1:0] leading;

  logic s4_sign;
  logic s4_zero_sign;
  logic [FP_EXP_W-1:0] s4_exp;
  logic [SUM_W-1:0] s4_sum;
  logic [LZ_W-1:0] s4_leading;

  always_comb begin
    leading = LZ_W'(EXT_W);
    for (int bit_index = 0; bit_index < EXT_W; bit_index++) begin
      if (s3_sum[bit_index]) leading = LZ_W'(EXT_W - 1 - bit_index);
    end
  end

  always_ff @(posedge i_clk) begin
    s4_sign <= s3_sign;
    s4_zero_sign <= s3_zero_sign;
    s4_exp <= s3_exp;
    s4_sum <= s3_sum;
    s4_leading <= leading;
  end

  // stage 5: normalize
  logic s5_sign;
  logic s5_zero;
  logic [EXT_W-1:0] s5_norm;
  wide_exp_t s5_exp;

  always_ff @(posedge i_clk) begin
    s5_zero <= s4_sum == '0;
    s5_sign <= s4_sum == '0 ? s4_zero_sign : s4_sign;
    if (s4_sum[SUM_W-1]) begin
      s5_norm <= {s4_sum[SUM_W-1:2], s4_sum[1] | s4_sum[0]};
      s5_exp  <= wide_exp_t'({1'b0, s4_exp}) + wide_exp_t'(1);
    end else begin
      s5_norm <= s4_sum[EXT_W-1:0] << s4_leading;
      s5_exp  <= wide_exp_t'({1'b0, s4_exp}) - wide_exp_t'({1'b0, s4_leading});
    end
  end

  // stage 6: round to nearest even and pack
  logic round_up;
  logic [FP_MAN_W:0] rounded;
  wide_exp_t exponent;
  logic [FP_FRAC_W-1:0] fraction;

  assign round_up = s5_norm[2] & (s5_norm[1] | s5_norm[0] | s5_norm[3]);
  assign rounded  = {1'b0, s5_norm[EXT_W-1:3]} + (FP_MAN_W + 1)'(round_up);
  assign exponent = s5_exp + wide_exp_t'(rounded[FP_MAN_W]);
  assign fraction = rounded[FP_MAN_W] ? rounded[FP_FRAC_W:1] : rounded[FP_FRAC_W-1:0];

  always_ff @(posedge i_clk) begin
    o_sum <= s5_zero ? {s5_sign, 31'd0} : fp_pack(s5_sign, exponent, fraction);
  end

  // valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FP_ADD_LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[FP_ADD_LATENCY-1];

`ifndef SYNTHESIS
  sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_sum));
`endif

endmodule
