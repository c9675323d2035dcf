module ozk_ilc_diverge
  import ozk_pkg::*;
#(
    localparam int MANT_W = 24,
    localparam int MSB_W  = $clog2(NORM_W)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic i_start,
    input logic [STEP_W-1:0] i_rho,
    input logic i_error_zero,
    input logic [MSB_W-1:0] i_error_msb,
    input logic [MANT_W-1:0] i_error_mant,
    input logic i_reference_zero,
    input logic [MSB_W-1:0] i_reference_msb,
    input logic [MANT_W-1:0] i_reference_mant,

    output logic o_valid,
    output logic o_diverged,
    output logic o_lower
);

  localparam int RHO_FRAC_BITS = 12;
  localparam int HALF_W = MANT_W / 2;
  localparam int SCALED_W = MANT_W + STEP_W;
  localparam int PARTIAL_W = HALF_W + STEP_W;
  localparam int COMPARE_HALF_W = SCALED_W / 2;
  localparam int DISTANCE_W = MSB_W + 2;
  localparam int MAX_DISTANCE = SCALED_W - MANT_W;

  // E(k) > rho * R is tested as mant_e * 2^d > rho * mant_r with
  // d = msb_e - msb_r + 12, both mantissas holding their leading one at bit 23
  logic [PARTIAL_W-1:0] partial_high_r;
  logic [PARTIAL_W-1:0] partial_low_r;
  logic signed [DISTANCE_W-1:0] distance_r;
  logic [MANT_W-1:0] error_mant_r;
  logic error_zero_r;
  logic reference_zero_r;
  logic rho_zero_r;
  logic lower_r;

  always_ff @(posedge i_clk) begin
    partial_high_r <= i_rho * i_reference_mant[MANT_W-1-:HALF_W];
    partial_low_r <= i_rho * i_reference_mant[HALF_W-1:0];
    distance_r <= DISTANCE_W'(i_error_msb) - DISTANCE_W'(i_reference_msb) + DISTANCE_W'(RHO_FRAC_BITS);
    error_mant_r <= i_error_mant;
    error_zero_r <= i_error_zero;
    reference_zero_r <= i_reference_zero;
    rho_zero_r <= i_rho == '0;
    lower_r <= {i_error_msb, i_error_mant} < {i_reference_msb, i_reference_mant};
  end

  // product and shifted error
  logic [SCALED_W-1:0] product_r;
  logic [SCALED_W-1:0] shifted_r;
  logic above_r;
  logic below_r;
  logic error_zero_d_r;
  logic reference_zero_d_r;
  logic rho_zero_d_r;
  logic lower_d_r;

  always_ff @(posedge i_clk) begin
    product_r <= (SCALED_W'(partial_high_r) << HALF_W) + SCALED_W'(partial_low_r);
    shifted_r <= SCALED_W'(error_mant_r) << distance_r[DISTANCE_W-2:0];
    above_r <= distance_r > DISTANCE_W'(MAX_DISTANCE);
    below_r <= distance_r < 0;
    error_zero_d_r <= error_zero_r;
    reference_zero_d_r <= reference_zero_r;
    rho_zero_d_r <= rho_zero_r;
    lower_d_r <= lower_r;
  end

  // compare in two halves
  logic high_greater_r;
  logic high_equal_r;
  logic low_greater_r;
  logic above_d_r;
  logic below_d_r;
  logic error_zero_dd_r;
  logic reference_zero_dd_r;
  logic rho_zero_dd_r;
  logic lower_dd_r;

  always_ff @(posedge i_clk) begin
    high_greater_r <= shifted_r[SCALED_W-1-:COMPARE_HALF_W] > product_r[SCALED_W-1-:COMPARE_HALF_W];
    high_equal_r <= shifted_r[SCALED_W-1-:COMPARE_HALF_W] == product_r[SCALED_W-1-:COMPARE_HALF_W];
    low_greater_r <= shifted_r[COMPARE_HALF_W-1:0] > product_r[COMPARE_HALF_W-1:0];
    above_d_r <= above_r;
    below_d_r <= below_r;
    error_zero_dd_r <= error_zero_d_r;
    reference_zero_dd_r <= reference_zero_d_r;
    rho_zero_dd_r <= rho_zero_d_r;
    lower_dd_r <= lower_d_r;
  end

  // decide
  logic [2:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[1:0], i_start};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_diverged <= 1'b0;
      o_lower <= 1'b0;
    end else begin
      o_valid <= valid_r[2] && !i_flush;
      if (valid_r[2]) begin
        if (error_zero_dd_r) o_diverged <= 1'b0;
        else if (reference_zero_dd_r || rho_zero_dd_r || above_d_r) o_diverged <= 1'b1;
        else if (below_d_r) o_diverged <= 1'b0;
        else o_diverged <= high_greater_r || (high_equal_r && low_greater_r);

        if (error_zero_dd_r) o_lower <= !reference_zero_dd_r;
        else if (reference_zero_dd_r) o_lower <= 1'b0;
        else o_lower <= lower_dd_r;
      end
    end
  end

`ifndef SYNTHESIS
  property p_mantissa_normalized;
    @(posedge i_clk) disable iff (!i_rst_n) i_start && !i_error_zero && !i_reference_zero |->
      i_error_mant[MANT_W-1] && i_reference_mant[MANT_W-1];
  endproperty
  a_mantissa_normalized :
  assert property (p_mantissa_normalized);
`endif

endmodule
