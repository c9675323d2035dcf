module ozk_fp_from_fixed
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
#(
    parameter int WIDTH = 48,
    parameter int FRAC  = 0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic signed [   WIDTH-1:0] i_data,
    input  logic signed [FP_EXP_W-1:0] i_scale,
    output logic                       o_valid,
    output fp32_t                      o_data
);

  // the absolute value is formed in two halves so no add exceeds 32 bits
  localparam int LOW_W = (WIDTH + 1) / 2;
  localparam int HIGH_W = WIDTH - LOW_W;
  localparam int LZ_W = $clog2(WIDTH + 1);
  localparam int ALIGNED_W = WIDTH > FP_MAN_W + 2 ? WIDTH : FP_MAN_W + 2;
  localparam int TOP_EXP = FP_BIAS + WIDTH - 1 - FRAC;

  if (WIDTH < 2 || WIDTH > 64) begin : g_width_check
    $error("ozk_fp_from_fixed supports 2 to 64 bits");
  end

  logic [FP_FROM_FIXED_LATENCY-1:0] valid_r;

  // stage 1: low half of the magnitude
  logic s1_sign;
  logic [FP_EXP_W-1:0] s1_scale;
  logic [HIGH_W-1:0] s1_high;
  logic [LOW_W:0] s1_low;

  always_ff @(posedge i_clk) begin
    s1_sign <= i_data[WIDTH-1];
    s1_scale <= i_scale;
    s1_high <= i_data[WIDTH-1] ? ~i_data[WIDTH-1:LOW_W] : i_data[WIDTH-1:LOW_W];
    s1_low <= i_data[WIDTH-1] ? {1'b0, ~i_data[LOW_W-1:0]} + (LOW_W + 1)'(1) : {1'b0, i_data[LOW_W-1:0]};
  end

  // stage 2: high half
  logic s2_sign;
  logic [FP_EXP_W-1:0] s2_scale;
  logic [WIDTH-1:0] s2_magnitude;

  always_ff @(posedge i_clk) begin
    s2_sign <= s1_sign;
    s2_scale <= s1_scale;
    s2_magnitude <= {s1_high + HIGH_W'(s1_low[LOW_W]), s1_low[LOW_W-1:0]};
  end

  // stage 3: leading zeros
  logic [LZ_W-1:0] leading;

  logic s3_sign;
  logic [FP_EXP_W-1:0] s3_scale;
  logic [WIDTH-1:0] s3_magnitude;
  logic [LZ_W-1:0] s3_leading;

  always_comb begin
    leading = LZ_W'(WIDTH);
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (s2_magnitude[bit_index]) leading = LZ_W'(WIDTH - 1 - bit_index);
    end
  end

  always_ff @(posedge i_clk) begin
    s3_sign <= s2_sign;
    s3_scale <= s2_scale;
    s3_magnitude <= s2_magnitude;
    s3_leading <= leading;
  end

  // stage 4: normalize, leading one at the top
  logic [ALIGNED_W-1:0] aligned;

  logic s4_sign;
  logic s4_zero;
  wide_exp_t s4_exp;
  logic [ALIGNED_W-1:0] s4_norm;

  always_comb begin
    aligned = '0;
    aligned[ALIGNED_W-1-:WIDTH] = s3_magnitude << s3_leading;
  end

  always_ff @(posedge i_clk) begin
    s4_sign <= s3_sign;
    s4_zero <= s3_magnitude == '0;
    s4_exp <= wide_exp_t'(TOP_EXP) + wide_exp_t'($signed(
        s3_scale
    )) - wide_exp_t'({1'b0, s3_leading});
    s4_norm <= aligned;
  end

  // stage 5: round to nearest even and pack
  logic [FP_MAN_W-1:0] mantissa;
  logic guard;
  logic sticky;
  logic round_up;
  logic [FP_MAN_W:0] rounded;
  wide_exp_t exponent;
  logic [FP_FRAC_W-1:0] fraction;

  assign mantissa = s4_norm[ALIGNED_W-1-:FP_MAN_W];
  assign guard = s4_norm[ALIGNED_W-1-FP_MAN_W];
  assign sticky = |s4_norm[ALIGNED_W-2-FP_MAN_W:0];
  assign round_up = guard & (sticky | mantissa[0]);
  assign rounded = {1'b0, mantissa} + (FP_MAN_W + 1)'(round_up);
  assign exponent = s4_exp + wide_exp_t'(rounded[FP_MAN_W]);
  assign fraction = rounded[FP_MAN_W] ? rounded[FP_FRAC_W:1] : rounded[FP_FRAC_W-1:0];

  always_ff @(posedge i_clk) begin
    o_data <= s4_zero ? FP_ZERO : fp_pack(s4_sign, exponent, fraction);
  end

  // valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FP_FROM_FIXED_LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[FP_FROM_FIXED_LATENCY-1];

`ifndef SYNTHESIS
  data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_data));
`endif

endmodule
