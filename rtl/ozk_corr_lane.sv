module ozk_corr_lane
  import ozk_pkg::*;
#(
    parameter int B_W = SAMPLE_W,
    parameter int ACCUMULATOR_W = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_valid,
    input logic                  i_first,
    input iq_t                   i_a,
    input logic signed [B_W-1:0] i_b_i,
    input logic signed [B_W-1:0] i_b_q,

    output logic                            o_accumulate,
    output logic signed [ACCUMULATOR_W-1:0] o_acc_re,
    output logic signed [ACCUMULATOR_W-1:0] o_acc_im
);

  localparam int LANE_PRODUCT_W = SAMPLE_W + B_W;
  localparam int LOW_W = ACCUMULATOR_W / 2;
  localparam int HIGH_W = ACCUMULATOR_W - LOW_W;
  localparam int PRODUCT_HIGH_W = LANE_PRODUCT_W - LOW_W;

  // conj(a) * b, four real products
  logic product_valid_r;
  logic product_first_r;
  logic signed [LANE_PRODUCT_W-1:0] ii_r;
  logic signed [LANE_PRODUCT_W-1:0] qq_r;
  logic signed [LANE_PRODUCT_W-1:0] iq_r;
  logic signed [LANE_PRODUCT_W-1:0] qi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_valid_r <= 1'b0;
    end else begin
      product_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    product_first_r <= i_first;
    ii_r <= LANE_PRODUCT_W'(i_a.i * i_b_i);
    qq_r <= LANE_PRODUCT_W'(i_a.q * i_b_q);
    iq_r <= LANE_PRODUCT_W'(i_a.i * i_b_q);
    qi_r <= LANE_PRODUCT_W'(i_a.q * i_b_i);
  end

  // The sums and accumulators are split at LOW_W. Each low half runs one
  // clock ahead of its high half and hands over a registered carry, so no
  // stage holds an add wider than 32 bits.

  // real and imaginary parts, low halves
  logic sum_valid_r;
  logic sum_first_r;
  logic [LOW_W-1:0] re_low_r;
  logic [LOW_W-1:0] im_low_r;
  logic re_carry_r;
  logic im_carry_r;
  logic signed [PRODUCT_HIGH_W-1:0] ii_high_r;
  logic signed [PRODUCT_HIGH_W-1:0] qq_high_r;
  logic signed [PRODUCT_HIGH_W-1:0] iq_high_r;
  logic signed [PRODUCT_HIGH_W-1:0] qi_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= product_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_first_r <= product_first_r;
    {re_carry_r, re_low_r} <= {1'b0, ii_r[LOW_W-1:0]} + {1'b0, qq_r[LOW_W-1:0]};
    {im_carry_r, im_low_r} <= {1'b0, iq_r[LOW_W-1:0]} + {1'b0, ~qi_r[LOW_W-1:0]} + (LOW_W + 1)'(1);
    ii_high_r <= ii_r[LANE_PRODUCT_W-1:LOW_W];
    qq_high_r <= qq_r[LANE_PRODUCT_W-1:LOW_W];
    iq_high_r <= iq_r[LANE_PRODUCT_W-1:LOW_W];
    qi_high_r <= qi_r[LANE_PRODUCT_W-1:LOW_W];
  end

  // low accumulators and high sums
  // The first sample of a pass replaces the sum.
  logic accumulate_first_r;
  logic accumulate_valid_r;
  logic [LOW_W-1:0] acc_re_low_r;
  logic [LOW_W-1:0] acc_im_low_r;
  logic acc_re_carry_r;
  logic acc_im_carry_r;
  logic signed [HIGH_W-1:0] re_high_r;
  logic signed [HIGH_W-1:0] im_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accumulate_valid_r <= 1'b0;
    end else begin
      accumulate_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    accumulate_first_r <= sum_first_r;
    re_high_r <= HIGH_W'(ii_high_r) + HIGH_W'(qq_high_r) + HIGH_W'(re_carry_r);
    im_high_r <= HIGH_W'(iq_high_r) + ~HIGH_W'(qi_high_r) + HIGH_W'(im_carry_r);
    if (sum_valid_r) begin
      {acc_re_carry_r, acc_re_low_r} <= {1'b0, sum_first_r ? LOW_W'(0) : acc_re_low_r} +
          {1'b0, re_low_r};
      {acc_im_carry_r, acc_im_low_r} <= {1'b0, sum_first_r ? LOW_W'(0) : acc_im_low_r} +
          {1'b0, im_low_r};
    end
  end

  // high accumulators
  logic signed [HIGH_W-1:0] acc_re_high_r;
  logic signed [HIGH_W-1:0] acc_im_high_r;

  always_ff @(posedge i_clk) begin
    if (accumulate_valid_r) begin
      acc_re_high_r <= (accumulate_first_r ? '0 : acc_re_high_r) + re_high_r +
          HIGH_W'(acc_re_carry_r);
      acc_im_high_r <= (accumulate_first_r ? '0 : acc_im_high_r) + im_high_r +
          HIGH_W'(acc_im_carry_r);
    end
  end

  assign o_accumulate = sum_valid_r;
  assign o_acc_re = {acc_re_high_r, acc_re_low_r};
  assign o_acc_im = {acc_im_high_r, acc_im_low_r};

`ifndef SYNTHESIS
  a_sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid_r |-> !$isunknown(
      {re_low_r, im_low_r, ii_high_r, qq_high_r, iq_high_r, qi_high_r}
  ));
`endif

endmodule
