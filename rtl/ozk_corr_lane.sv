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
  localparam int SUM_W = LANE_PRODUCT_W + 1;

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

  // real and imaginary parts
  logic sum_valid_r;
  logic sum_first_r;
  logic signed [SUM_W-1:0] re_r;
  logic signed [SUM_W-1:0] im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= product_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_first_r <= product_first_r;
    re_r <= SUM_W'(ii_r) + SUM_W'(qq_r);
    im_r <= SUM_W'(iq_r) - SUM_W'(qi_r);
  end

  // accumulate, the first sample of a pass replaces the sum
  logic signed [ACCUMULATOR_W-1:0] acc_re_r;
  logic signed [ACCUMULATOR_W-1:0] acc_im_r;

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      acc_re_r <= (sum_first_r ? '0 : acc_re_r) + ACCUMULATOR_W'(re_r);
      acc_im_r <= (sum_first_r ? '0 : acc_im_r) + ACCUMULATOR_W'(im_r);
    end
  end

  assign o_accumulate = sum_valid_r;
  assign o_acc_re = acc_re_r;
  assign o_acc_im = acc_im_r;

`ifndef SYNTHESIS
  a_sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid_r |-> !$isunknown(
      {re_r, im_r}
  ));
`endif

endmodule
