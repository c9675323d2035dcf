module ozk_fp_to_fixed
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
#(
    parameter int WIDTH = 16,
    parameter int FRAC  = 13
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  fp32_t                   i_data,
    output logic                    o_valid,
    output logic signed [WIDTH-1:0] o_data,
    output logic                    o_saturated
);

  // integer magnitude before saturation, one bit above the output range
  localparam int INT_W = 32;
  localparam int MAX_LEFT = INT_W - FP_MAN_W - 1;
  localparam int RIGHT_LIMIT = FP_MAN_W + 1;
  localparam int UNIT_EXP = FP_BIAS + FP_FRAC_W - FRAC;
  localparam logic [INT_W:0] POSITIVE_LIMIT = (INT_W + 1)'(2 ** (WIDTH - 1) - 1);
  localparam logic [INT_W:0] NEGATIVE_LIMIT = (INT_W + 1)'(2 ** (WIDTH - 1));

  if (WIDTH < 2 || WIDTH > 31) begin : g_width_check
    $error("ozk_fp_to_fixed supports 2 to 31 bits");
  end

  logic [FP_TO_FIXED_LATENCY-1:0] valid_r;

  // stage 1: shift distance, positive to the right
  logic s1_sign;
  logic s1_zero;
  logic [FP_MAN_W-1:0] s1_man;
  wide_exp_t s1_right;

  always_ff @(posedge i_clk) begin
    s1_sign  <= i_data[31];
    s1_zero  <= fp_is_zero(i_data);
    s1_man   <= {1'b1, i_data[22:0]};
    s1_right <= wide_exp_t'(UNIT_EXP) - wide_exp_t'({1'b0, i_data[30:23]});
  end

  // stage 2: shift with guard and sticky
  logic [5:0] right;
  logic [FP_MAN_W+RIGHT_LIMIT-1:0] shifted;

  logic s2_sign;
  logic s2_zero;
  logic s2_overflow;
  logic [INT_W-1:0] s2_int;
  logic s2_guard;
  logic s2_sticky;

  assign right   = s1_right > wide_exp_t'(RIGHT_LIMIT) ? 6'(RIGHT_LIMIT) : 6'(s1_right);
  assign shifted = {s1_man, RIGHT_LIMIT'(0)} >> right;

  always_ff @(posedge i_clk) begin
    s2_sign <= s1_sign;
    s2_zero <= s1_zero;
    if (s1_right >= 0) begin
      s2_overflow <= 1'b0;
      s2_int <= INT_W'(shifted[FP_MAN_W+RIGHT_LIMIT-1:RIGHT_LIMIT]);
      s2_guard <= shifted[RIGHT_LIMIT-1];
      s2_sticky <= |shifted[RIGHT_LIMIT-2:0];
    end else begin
      s2_overflow <= -s1_right > wide_exp_t'(MAX_LEFT);
      s2_int <= INT_W'(s1_man) << (-s1_right);
      s2_guard <= 1'b0;
      s2_sticky <= 1'b0;
    end
  end

  // stage 3: round to nearest even
  logic round_up;

  logic s3_sign;
  logic s3_zero;
  logic s3_overflow;
  logic [INT_W:0] s3_magnitude;

  assign round_up = s2_guard & (s2_sticky | s2_int[0]);

  always_ff @(posedge i_clk) begin
    s3_sign <= s2_sign;
    s3_zero <= s2_zero;
    s3_overflow <= s2_overflow;
    s3_magnitude <= {1'b0, s2_int} + (INT_W + 1)'(round_up);
  end

  // stage 4: sign and saturation
  logic saturate;

  assign saturate = !s3_zero &&
      (s3_overflow || s3_magnitude > (s3_sign ? NEGATIVE_LIMIT : POSITIVE_LIMIT));

  always_ff @(posedge i_clk) begin
    o_saturated <= saturate;
    if (s3_zero) begin
      o_data <= '0;
    end else if (saturate) begin
      o_data <= s3_sign ? {1'b1, (WIDTH - 1)'(0)} : {1'b0, {(WIDTH - 1) {1'b1}}};
    end else begin
      o_data <= s3_sign ? -WIDTH'(s3_magnitude) : WIDTH'(s3_magnitude);
    end
  end

  // valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FP_TO_FIXED_LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[FP_TO_FIXED_LATENCY-1];

`ifndef SYNTHESIS
  data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_data, o_saturated}
  ));
`endif

endmodule
