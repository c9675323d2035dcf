module ozk_ilc_gain
  import ozk_pkg::*;
#(
    parameter  int SIDE_W   = 1,
    localparam int ENERGY_W = 2 * ADAPT_W,
    localparam int DELTA_W  = ADAPT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic [  STEP_W-1:0] i_beta,
    input logic [ENERGY_W-1:0] i_threshold_sq,

    input logic i_valid,
    input adapt_iq_t i_error,
    input adapt_iq_t i_play,
    input adapt_iq_t i_obs,
    input logic [SIDE_W-1:0] i_side,

    output logic o_valid,
    output logic signed [DELTA_W-1:0] o_delta_i,
    output logic signed [DELTA_W-1:0] o_delta_q,
    output logic o_low,
    output logic [SIDE_W-1:0] o_side
);

  localparam int LATENCY = 19;
  localparam int SQUARE_W = 2 * ADAPT_W;
  localparam int ZEROS_W = $clog2(ENERGY_W);
  localparam int SHIFT_W = ZEROS_W - 1;
  localparam int MANT_W = 16;
  localparam int RECIP_W = 17;
  localparam int SHIFTED_W = ADAPT_W + 1;
  localparam int SCALED_W = SHIFTED_W + RECIP_W;
  localparam int INVERSE_SHIFT = 18;
  localparam int CROSS_W = 2 * ADAPT_W;
  localparam int SUM_W = CROSS_W + 1;
  localparam int RATIO_SHIFT = 18;
  localparam int ERROR_SHIFT = 14;
  localparam int BETA_SHIFT = 13;
  localparam int BETA_PRODUCT_W = ADAPT_W + STEP_W + 1;
  localparam int SAMPLE_MAX = 2 ** (ADAPT_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (ADAPT_W - 1));
  localparam int DELTA_MAX = 2 ** (DELTA_W - 1) - 1;
  localparam int DELTA_MIN = -(2 ** (DELTA_W - 1));

  typedef logic signed [ADAPT_W-1:0] sample_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  let saturate_sum(value) = sample_t'(value > sum_t'(SAMPLE_MAX) ? sum_t'(SAMPLE_MAX) :
                                      value < sum_t'(SAMPLE_MIN) ? sum_t'(SAMPLE_MIN) : value);

  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_valid};
  end

  assign o_valid = valid_r[LATENCY-1];

  // squares of y
  logic [SQUARE_W-1:0] square_i_r;
  logic [SQUARE_W-1:0] square_q_r;
  adapt_iq_t error_1_r;
  adapt_iq_t play_1_r;
  adapt_iq_t obs_1_r;
  logic [SIDE_W-1:0] side_1_r;

  always_ff @(posedge i_clk) begin
    square_i_r <= SQUARE_W'(i_obs.i * i_obs.i);
    square_q_r <= SQUARE_W'(i_obs.q * i_obs.q);
    error_1_r <= i_error;
    play_1_r <= i_play;
    obs_1_r <= i_obs;
    side_1_r <= i_side;
  end

  // |y|^2
  logic [ENERGY_W-1:0] power_r;
  adapt_iq_t error_2_r;
  adapt_iq_t play_2_r;
  adapt_iq_t obs_2_r;
  logic [SIDE_W-1:0] side_2_r;

  always_ff @(posedge i_clk) begin
    power_r   <= square_i_r + square_q_r;
    error_2_r <= error_1_r;
    play_2_r  <= play_1_r;
    obs_2_r   <= obs_1_r;
    side_2_r  <= side_1_r;
  end

  // threshold and leading zeros
  logic low_r;
  logic [ZEROS_W-1:0] zeros_r;
  logic [ENERGY_W-1:0] power_d_r;
  adapt_iq_t error_3_r;
  adapt_iq_t play_3_r;
  adapt_iq_t obs_3_r;
  logic [SIDE_W-1:0] side_3_r;

  always_ff @(posedge i_clk) begin
    low_r   <= power_r == '0 || power_r < i_threshold_sq;
    zeros_r <= ZEROS_W'(ENERGY_W - 1);
    for (int bit_index = 0; bit_index < ENERGY_W; bit_index++) begin
      if (power_r[bit_index]) zeros_r <= ZEROS_W'(ENERGY_W - 1 - bit_index);
    end
    power_d_r <= power_r;
    error_3_r <= error_2_r;
    play_3_r  <= play_2_r;
    obs_3_r   <= obs_2_r;
    side_3_r  <= side_2_r;
  end

  // normalize, y is shifted by half the zeros so |y_n|^2 lies in [2^34, 2^36)
  // verilator lint_off UNUSEDSIGNAL
  // the mantissa keeps the top 16 bits of the normalized power
  logic [ENERGY_W-1:0] power_norm;
  // verilator lint_on UNUSEDSIGNAL
  logic [MANT_W-1:0] mant_r;
  logic signed [SHIFTED_W-1:0] norm_i_r;
  logic signed [SHIFTED_W-1:0] norm_q_r;
  logic odd_r;
  logic [SHIFT_W-1:0] half_zeros_r;
  logic low_d_r;
  adapt_iq_t error_4_r;
  adapt_iq_t play_4_r;
  logic [SIDE_W-1:0] side_4_r;

  assign power_norm = power_d_r << zeros_r;

  always_ff @(posedge i_clk) begin
    mant_r <= low_r ? MANT_W'(1 << (MANT_W - 1)) : power_norm[ENERGY_W-1-:MANT_W];
    norm_i_r <= SHIFTED_W'(obs_3_r.i) <<< zeros_r[ZEROS_W-1:1];
    norm_q_r <= SHIFTED_W'(obs_3_r.q) <<< zeros_r[ZEROS_W-1:1];
    odd_r <= zeros_r[0];
    half_zeros_r <= zeros_r[ZEROS_W-1:1];
    low_d_r <= low_r;
    error_4_r <= error_3_r;
    play_4_r <= play_3_r;
    side_4_r <= side_3_r;
  end

  // reciprocal of the normalized power
  localparam int RECIP_SIDE_W = 2 * SHIFTED_W + 1 + SHIFT_W + 1 + 4 * ADAPT_W + SIDE_W;

  logic [RECIP_W-1:0] recip;
  logic signed [SHIFTED_W-1:0] norm_i_5;
  logic signed [SHIFTED_W-1:0] norm_q_5;
  logic odd_5;
  logic [SHIFT_W-1:0] half_zeros_5;
  logic low_5;
  adapt_iq_t error_5;
  adapt_iq_t play_5;
  logic [SIDE_W-1:0] side_5;

  ozk_recip #(
      .SIDE_W(RECIP_SIDE_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_mant (mant_r),
      .i_side ({norm_i_r, norm_q_r, odd_r, half_zeros_r, low_d_r, error_4_r, play_4_r, side_4_r}),
      .o_recip(recip),
      .o_side ({norm_i_5, norm_q_5, odd_5, half_zeros_5, low_5, error_5, play_5, side_5})
  );

  // conj(y_n) times the reciprocal
  logic signed [SCALED_W:0] scaled_i_r;
  logic signed [SCALED_W:0] scaled_q_r;
  logic odd_6_r;
  logic [SHIFT_W-1:0] half_zeros_6_r;
  logic low_6_r;
  adapt_iq_t error_6_r;
  adapt_iq_t play_6_r;
  logic [SIDE_W-1:0] side_6_r;

  always_ff @(posedge i_clk) begin
    scaled_i_r <= norm_i_5 * $signed({1'b0, recip});
    scaled_q_r <= norm_q_5 * $signed({1'b0, recip});
    odd_6_r <= odd_5;
    half_zeros_6_r <= half_zeros_5;
    low_6_r <= low_5;
    error_6_r <= error_5;
    play_6_r <= play_5;
    side_6_r <= side_5;
  end

  // 1/y = inverse * 2^(half_zeros - 17), inverse is at most 2^16 in magnitude
  // verilator lint_off UNUSEDSIGNAL
  // the shifted products keep their top bits only
  logic signed [SCALED_W:0] shifted_i;
  logic signed [SCALED_W:0] shifted_q;
  // verilator lint_on UNUSEDSIGNAL
  sample_t inverse_i_r;
  sample_t inverse_q_r;
  logic [SHIFT_W-1:0] half_zeros_7_r;
  logic low_7_r;
  adapt_iq_t error_7_r;
  adapt_iq_t play_7_r;
  logic [SIDE_W-1:0] side_7_r;

  assign shifted_i = odd_6_r ? scaled_i_r >>> (INVERSE_SHIFT - 1) : scaled_i_r >>> INVERSE_SHIFT;
  assign shifted_q = odd_6_r ? scaled_q_r >>> (INVERSE_SHIFT - 1) : scaled_q_r >>> INVERSE_SHIFT;

  always_ff @(posedge i_clk) begin
    inverse_i_r <= sample_t'(shifted_i);
    inverse_q_r <= -sample_t'(shifted_q);
    half_zeros_7_r <= half_zeros_6_r;
    low_7_r <= low_6_r;
    error_7_r <= error_6_r;
    play_7_r <= play_6_r;
    side_7_r <= side_6_r;
  end

  // u times 1/y
  logic signed [CROSS_W-1:0] ratio_ii_r;
  logic signed [CROSS_W-1:0] ratio_qq_r;
  logic signed [CROSS_W-1:0] ratio_iq_r;
  logic signed [CROSS_W-1:0] ratio_qi_r;
  logic [SHIFT_W-1:0] half_zeros_8_r;
  logic low_8_r;
  adapt_iq_t error_8_r;
  logic [SIDE_W-1:0] side_8_r;

  always_ff @(posedge i_clk) begin
    ratio_ii_r <= play_7_r.i * inverse_i_r;
    ratio_qq_r <= play_7_r.q * inverse_q_r;
    ratio_iq_r <= play_7_r.i * inverse_q_r;
    ratio_qi_r <= play_7_r.q * inverse_i_r;
    half_zeros_8_r <= half_zeros_7_r;
    low_8_r <= low_7_r;
    error_8_r <= error_7_r;
    side_8_r <= side_7_r;
  end

  sum_t ratio_i_r;
  sum_t ratio_q_r;
  logic [SHIFT_W-1:0] half_zeros_9_r;
  logic low_9_r;
  adapt_iq_t error_9_r;
  logic [SIDE_W-1:0] side_9_r;

  always_ff @(posedge i_clk) begin
    ratio_i_r <= sum_t'(ratio_ii_r) - sum_t'(ratio_qq_r);
    ratio_q_r <= sum_t'(ratio_iq_r) + sum_t'(ratio_qi_r);
    half_zeros_9_r <= half_zeros_8_r;
    low_9_r <= low_8_r;
    error_9_r <= error_8_r;
    side_9_r <= side_8_r;
  end

  // to Q4.14, one guard bit kept for rounding
  localparam int RATIO_GUARD_SHIFT = RATIO_SHIFT;
  sum_t ratio_guard_i_r;
  sum_t ratio_guard_q_r;
  logic low_10_r;
  adapt_iq_t error_10_r;
  logic [SIDE_W-1:0] side_10_r;

  always_ff @(posedge i_clk) begin
    ratio_guard_i_r <= ratio_i_r >>> (SHIFT_W'(RATIO_GUARD_SHIFT) - half_zeros_9_r);
    ratio_guard_q_r <= ratio_q_r >>> (SHIFT_W'(RATIO_GUARD_SHIFT) - half_zeros_9_r);
    low_10_r <= low_9_r;
    error_10_r <= error_9_r;
    side_10_r <= side_9_r;
  end

  sample_t gain_i_r;
  sample_t gain_q_r;
  logic low_11_r;
  adapt_iq_t error_11_r;
  logic [SIDE_W-1:0] side_11_r;

  always_ff @(posedge i_clk) begin
    gain_i_r   <= saturate_sum((ratio_guard_i_r + sum_t'(1)) >>> 1);
    gain_q_r   <= saturate_sum((ratio_guard_q_r + sum_t'(1)) >>> 1);
    low_11_r   <= low_10_r;
    error_11_r <= error_10_r;
    side_11_r  <= side_10_r;
  end

  // e times u/y
  logic signed [CROSS_W-1:0] update_ii_r;
  logic signed [CROSS_W-1:0] update_qq_r;
  logic signed [CROSS_W-1:0] update_iq_r;
  logic signed [CROSS_W-1:0] update_qi_r;
  logic low_12_r;
  logic [SIDE_W-1:0] side_12_r;

  always_ff @(posedge i_clk) begin
    update_ii_r <= error_11_r.i * gain_i_r;
    update_qq_r <= error_11_r.q * gain_q_r;
    update_iq_r <= error_11_r.i * gain_q_r;
    update_qi_r <= error_11_r.q * gain_i_r;
    low_12_r <= low_11_r;
    side_12_r <= side_11_r;
  end

  sum_t update_i_r;
  sum_t update_q_r;
  logic low_13_r;
  logic [SIDE_W-1:0] side_13_r;

  always_ff @(posedge i_clk) begin
    update_i_r <= sum_t'(update_ii_r) - sum_t'(update_qq_r);
    update_q_r <= sum_t'(update_iq_r) + sum_t'(update_qi_r);
    low_13_r   <= low_12_r;
    side_13_r  <= side_12_r;
  end

  // back to Q2.16
  localparam sum_t ERROR_ROUND = sum_t'(1 << (ERROR_SHIFT - 1));
  sample_t scaled_update_i_r;
  sample_t scaled_update_q_r;
  logic low_14_r;
  logic [SIDE_W-1:0] side_14_r;

  always_ff @(posedge i_clk) begin
    scaled_update_i_r <= saturate_sum((update_i_r + ERROR_ROUND) >>> ERROR_SHIFT);
    scaled_update_q_r <= saturate_sum((update_q_r + ERROR_ROUND) >>> ERROR_SHIFT);
    low_14_r <= low_13_r;
    side_14_r <= side_13_r;
  end

  // times beta
  typedef logic signed [BETA_PRODUCT_W-1:0] beta_product_t;
  beta_product_t beta_i_r;
  beta_product_t beta_q_r;
  logic low_15_r;
  logic [SIDE_W-1:0] side_15_r;

  always_ff @(posedge i_clk) begin
    beta_i_r  <= scaled_update_i_r * $signed({1'b0, i_beta});
    beta_q_r  <= scaled_update_q_r * $signed({1'b0, i_beta});
    low_15_r  <= low_14_r;
    side_15_r <= side_14_r;
  end

  localparam beta_product_t BETA_ROUND = beta_product_t'(1 << (BETA_SHIFT - 1));

  let saturate_delta(value) =
      DELTA_W'(value > beta_product_t'(DELTA_MAX) ? beta_product_t'(DELTA_MAX) :
               value < beta_product_t'(DELTA_MIN) ? beta_product_t'(DELTA_MIN) : value);

  always_ff @(posedge i_clk) begin
    o_delta_i <= saturate_delta((beta_i_r + BETA_ROUND) >>> BETA_SHIFT);
    o_delta_q <= saturate_delta((beta_q_r + BETA_ROUND) >>> BETA_SHIFT);
    o_low <= low_15_r;
    o_side <= side_15_r;
  end

`ifndef SYNTHESIS
  // a zero error gives a zero update, whatever the reciprocal
  logic [LATENCY-1:0] zero_error_r;

  always_ff @(posedge i_clk) begin
    zero_error_r <= {zero_error_r[LATENCY-2:0], i_error == '0};
  end

  property p_zero_error_zero_delta;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && zero_error_r[LATENCY-1] |-> o_delta_i == '0 && o_delta_q == '0;
  endproperty
  a_zero_error_zero_delta :
  assert property (p_zero_error_zero_delta);
`endif

endmodule
