module ozk_corr_basis
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input branch_cfg_t [MAX_BRANCHES-1:0] i_branch_cfg,
    input coeff_map_t  [      COEFFS-1:0] i_coeff_map,
    input col_shift_t  [      COEFFS-1:0] i_col_shift,

    input logic      i_valid,
    input logic      i_first,
    input logic      i_last,
    input iq_t       i_x,
    input adapt_iq_t i_r,

    output logic                   o_valid,
    output logic                   o_first,
    output logic                   o_last,
    output iq_t       [COEFFS-1:0] o_column,
    output adapt_iq_t              o_r,
    output logic                   o_saturated,
    output mag_t                   o_peak
);

  localparam int POWERS = 1 << POWER_W;
  localparam int TAPS = MAX_TAP + 1;
  localparam int MANTISSA_W = MAG_W;
  localparam int EXP_W = 9;
  localparam int SHIFT_W = 10;
  localparam int COLUMN_PRODUCT_W = SAMPLE_W + MANTISSA_W;
  localparam int WIDE_W = COLUMN_PRODUCT_W + SAMPLE_W;
  localparam int RIGHT_W = $clog2(WIDE_W);
  localparam int LEADING_W = $clog2(MAG_W + 1);
  localparam int POWER_STAGES = 4;
  localparam int X_DELAY = CORDIC_LATENCY + 1 + POWER_STAGES;
  localparam int PEAK_TAP = CORDIC_LATENCY - 1;
  localparam int LATENCY = X_DELAY + 6;

  // mantissa in [1/2, 1) with its top bit set, value mantissa * 2^(exponent - 16)
  typedef struct packed {
    logic signed [EXP_W-1:0] exponent;
    logic [MANTISSA_W-1:0]   mantissa;
  } power_t;

  localparam logic signed [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(SAMPLE_W);
  localparam logic signed [SHIFT_W-1:0] SHIFT_MIN = -SHIFT_W'(COLUMN_PRODUCT_W - 1);

  localparam power_t POWER_ONE = '{
      exponent: EXP_W'(1),
      mantissa: MANTISSA_W'(1) << (MANTISSA_W - 1)
  };

  // the product of two mantissas in [1/2, 1) needs at most one bit of normalization
  function automatic power_t power_mul(power_t a, power_t b);
    logic [2*MANTISSA_W-1:0] product;
    power_t result;
    product = {MANTISSA_W'(0), a.mantissa} * {MANTISSA_W'(0), b.mantissa};
    if (product[2*MANTISSA_W-1]) begin
      result.mantissa = product[2*MANTISSA_W-1-:MANTISSA_W];
      result.exponent = a.exponent + b.exponent;
    end else begin
      result.mantissa = product[2*MANTISSA_W-2-:MANTISSA_W];
      result.exponent = a.exponent + b.exponent - EXP_W'(1);
    end
    return result;
  endfunction

  // input register
  logic input_valid_r;
  logic input_first_r;
  logic input_last_r;
  iq_t  input_x_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_valid_r <= 1'b0;
    end else begin
      input_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    input_first_r <= i_first;
    input_last_r <= i_last;
    input_x_r <= i_x;
  end

  // magnitude
  mag_t magnitude;

  ozk_cordic_mag u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sample(input_x_r),
      .o_mag   (magnitude)
  );

  // normalize the magnitude
  logic [LEADING_W-1:0] leading;
  power_t magnitude_r;

  always_comb begin
    leading = LEADING_W'(MAG_W);
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (magnitude[bit_index]) leading = LEADING_W'(MAG_W - 1 - bit_index);
    end
  end

  always_ff @(posedge i_clk) begin
    magnitude_r.mantissa <= magnitude << leading;
    magnitude_r.exponent <= EXP_W'(1) - EXP_W'(leading);
  end

  // powers |x|^(2p), p = 1 to 7, one multiply per stage
  power_t [POWERS-1:0] power_s1_r;
  power_t [POWERS-1:0] power_s2_r;
  power_t [POWERS-1:0] power_s3_r;
  power_t [POWERS-1:0] power_s4_r;

  always_ff @(posedge i_clk) begin
    power_s1_r <= '0;
    power_s1_r[1] <= power_mul(magnitude_r, magnitude_r);
  end

  always_ff @(posedge i_clk) begin
    power_s2_r <= power_s1_r;
    power_s2_r[2] <= power_mul(power_s1_r[1], power_s1_r[1]);
  end

  always_ff @(posedge i_clk) begin
    power_s3_r <= power_s2_r;
    power_s3_r[3] <= power_mul(power_s2_r[2], power_s2_r[1]);
    power_s3_r[4] <= power_mul(power_s2_r[2], power_s2_r[2]);
  end

  always_ff @(posedge i_clk) begin
    power_s4_r <= power_s3_r;
    power_s4_r[5] <= power_mul(power_s3_r[4], power_s3_r[1]);
    power_s4_r[6] <= power_mul(power_s3_r[4], power_s3_r[2]);
    power_s4_r[7] <= power_mul(power_s3_r[4], power_s3_r[3]);
  end

  // sample and flags delayed to the powers
  logic [X_DELAY-1:0] valid_pipe_r;
  logic [X_DELAY-1:0] first_pipe_r;
  logic [X_DELAY-1:0] last_pipe_r;
  iq_t x_pipe_r[X_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[X_DELAY-2:0], input_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    first_pipe_r <= {first_pipe_r[X_DELAY-2:0], input_first_r};
    last_pipe_r  <= {last_pipe_r[X_DELAY-2:0], input_last_r};
    x_pipe_r[0]  <= input_x_r;
    for (int stage = 1; stage < X_DELAY; stage++) begin
      x_pipe_r[stage] <= x_pipe_r[stage-1];
    end
  end

  // reference peak
  // The component magnitudes take part because the CORDIC magnitude can fall
  // an LSB or two below |I| or |Q|, and the column bound needs both.
  logic peak_abs_valid_r;
  logic peak_abs_first_r;
  mag_t peak_abs_i_r;
  mag_t peak_abs_q_r;
  mag_t peak_abs_mag_r;
  logic peak_pair_valid_r;
  logic peak_pair_first_r;
  mag_t peak_pair_component_r;
  mag_t peak_pair_mag_r;
  logic peak_sample_valid_r;
  logic peak_sample_first_r;
  mag_t peak_sample_r;
  mag_t peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_abs_valid_r <= 1'b0;
      peak_pair_valid_r <= 1'b0;
      peak_sample_valid_r <= 1'b0;
      peak_r <= '0;
    end else begin
      peak_abs_valid_r <= valid_pipe_r[PEAK_TAP];
      peak_pair_valid_r <= peak_abs_valid_r;
      peak_sample_valid_r <= peak_pair_valid_r;
      if (peak_sample_valid_r) begin
        peak_r <= peak_sample_first_r || peak_sample_r > peak_r ? peak_sample_r : peak_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    peak_abs_first_r <= first_pipe_r[PEAK_TAP];
    peak_abs_i_r <= x_pipe_r[PEAK_TAP].i[SAMPLE_W-1] ? mag_t'(-x_pipe_r[PEAK_TAP].i) :
        mag_t'(x_pipe_r[PEAK_TAP].i);
    peak_abs_q_r <= x_pipe_r[PEAK_TAP].q[SAMPLE_W-1] ? mag_t'(-x_pipe_r[PEAK_TAP].q) :
        mag_t'(x_pipe_r[PEAK_TAP].q);
    peak_abs_mag_r <= magnitude;
    peak_pair_first_r <= peak_abs_first_r;
    peak_pair_component_r <= peak_abs_i_r > peak_abs_q_r ? peak_abs_i_r : peak_abs_q_r;
    peak_pair_mag_r <= peak_abs_mag_r;
    peak_sample_first_r <= peak_pair_first_r;
    peak_sample_r <= peak_pair_component_r > peak_pair_mag_r ? peak_pair_component_r :
        peak_pair_mag_r;
  end

  assign o_peak = peak_r;

  // tap line
  // The first sample of a pass clears the history, so samples before index 0
  // read as zero and a pass never sees the previous one.
  logic tap_valid_r;
  logic tap_first_r;
  logic tap_last_r;
  iq_t x_tap_r[TAPS];
  power_t [POWERS-1:0] power_tap_r[TAPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_valid_r <= 1'b0;
    end else begin
      tap_valid_r <= valid_pipe_r[X_DELAY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    tap_first_r <= first_pipe_r[X_DELAY-1];
    tap_last_r  <= last_pipe_r[X_DELAY-1];
    if (valid_pipe_r[X_DELAY-1]) begin
      x_tap_r[0] <= x_pipe_r[X_DELAY-1];
      power_tap_r[0] <= power_s4_r;
      for (int tap = 1; tap < TAPS; tap++) begin
        x_tap_r[tap] <= first_pipe_r[X_DELAY-1] ? '0 : x_tap_r[tap-1];
        power_tap_r[tap] <= first_pipe_r[X_DELAY-1] ? '0 : power_tap_r[tap-1];
      end
    end
  end

  // branch taps
  logic branch_valid_r;
  logic branch_first_r;
  logic branch_last_r;
  iq_t branch_x_r[MAX_BRANCHES];
  power_t [POWERS-1:0] branch_power_r[MAX_BRANCHES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      branch_valid_r <= 1'b0;
    end else begin
      branch_valid_r <= tap_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    branch_first_r <= tap_first_r;
    branch_last_r  <= tap_last_r;
    for (int branch = 0; branch < MAX_BRANCHES; branch++) begin
      branch_x_r[branch] <= x_tap_r[i_branch_cfg[branch].delay];
      branch_power_r[branch] <= power_tap_r[i_branch_cfg[branch].delay+i_branch_cfg[branch].lag];
    end
  end

  // coefficient operands
  logic coeff_valid_r;
  logic coeff_first_r;
  logic coeff_last_r;
  iq_t coeff_x_r[COEFFS];
  power_t coeff_power_r[COEFFS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coeff_valid_r <= 1'b0;
    end else begin
      coeff_valid_r <= branch_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    coeff_first_r <= branch_first_r;
    coeff_last_r  <= branch_last_r;
    for (int coeff = 0; coeff < COEFFS; coeff++) begin
      if (i_coeff_map[coeff].enable && 32'(i_coeff_map[coeff].branch) < MAX_BRANCHES) begin
        coeff_x_r[coeff] <= branch_x_r[i_coeff_map[coeff].branch];
        coeff_power_r[coeff] <= i_coeff_map[coeff].power == '0 ? POWER_ONE :
            branch_power_r[i_coeff_map[coeff].branch][i_coeff_map[coeff].power];
      end else begin
        coeff_x_r[coeff] <= '0;
        coeff_power_r[coeff] <= POWER_ONE;
      end
    end
  end

  // products and shift counts
  logic product_valid_r;
  logic product_first_r;
  logic product_last_r;
  logic signed [COLUMN_PRODUCT_W-1:0] product_i_r[COEFFS];
  logic signed [COLUMN_PRODUCT_W-1:0] product_q_r[COEFFS];
  logic signed [SHIFT_W-1:0] shift_r[COEFFS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_valid_r <= 1'b0;
    end else begin
      product_valid_r <= coeff_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    product_first_r <= coeff_first_r;
    product_last_r  <= coeff_last_r;
    for (int coeff = 0; coeff < COEFFS; coeff++) begin
      product_i_r[coeff] <= COLUMN_PRODUCT_W'(coeff_x_r[coeff].i * $signed(
          {1'b0, coeff_power_r[coeff].mantissa}
      ));
      product_q_r[coeff] <= COLUMN_PRODUCT_W'(coeff_x_r[coeff].q * $signed(
          {1'b0, coeff_power_r[coeff].mantissa}
      ));
      shift_r[coeff] <= SHIFT_W'(coeff_power_r[coeff].exponent) + SHIFT_W'(i_col_shift[coeff])
          - SHIFT_W'(MANTISSA_W);
    end
  end

  // scale by 2^shift, truncate toward minus infinity and saturate to Q1.15
  function automatic logic [RIGHT_W-1:0] right_shift(logic signed [SHIFT_W-1:0] shift);
    logic [RIGHT_W-1:0] amount;
    if (shift >= SHIFT_MAX) begin
      amount = '0;
    end else if (shift <= SHIFT_MIN) begin
      amount = RIGHT_W'(SAMPLE_W + COLUMN_PRODUCT_W - 1);
    end else begin
      amount = RIGHT_W'(SHIFT_MAX - shift);
    end
    return amount;
  endfunction

  function automatic logic [SAMPLE_W:0] scale(logic signed [COLUMN_PRODUCT_W-1:0] product,
                                              logic signed [SHIFT_W-1:0] shift);
    logic signed [WIDE_W-1:0] wide;
    logic out_of_range;
    sample_t value;
    wide = $signed({product, SAMPLE_W'(0)}) >>> right_shift(shift);
    out_of_range = wide[WIDE_W-1:SAMPLE_W-1] != '0 && wide[WIDE_W-1:SAMPLE_W-1] != '1;
    if (!out_of_range) value = wide[SAMPLE_W-1:0];
    else if (wide[WIDE_W-1]) value = {1'b1, (SAMPLE_W - 1)'(0)};
    else value = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    return {out_of_range, value};
  endfunction

  logic out_valid_r;
  logic out_first_r;
  logic out_last_r;
  iq_t [COEFFS-1:0] column_r;
  logic saturated_r;
  logic [2*COEFFS-1:0] overflow;
  logic [SAMPLE_W:0] scaled_i[COEFFS];
  logic [SAMPLE_W:0] scaled_q[COEFFS];

  always_comb begin
    for (int coeff = 0; coeff < COEFFS; coeff++) begin
      scaled_i[coeff] = scale(product_i_r[coeff], shift_r[coeff]);
      scaled_q[coeff] = scale(product_q_r[coeff], shift_r[coeff]);
      overflow[2*coeff] = scaled_i[coeff][SAMPLE_W];
      overflow[2*coeff+1] = scaled_q[coeff][SAMPLE_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      saturated_r <= 1'b0;
    end else begin
      out_valid_r <= product_valid_r;
      saturated_r <= product_valid_r && |overflow;
    end
  end

  always_ff @(posedge i_clk) begin
    out_first_r <= product_first_r;
    out_last_r  <= product_last_r;
    for (int coeff = 0; coeff < COEFFS; coeff++) begin
      column_r[coeff].i <= scaled_i[coeff][SAMPLE_W-1:0];
      column_r[coeff].q <= scaled_q[coeff][SAMPLE_W-1:0];
    end
  end

  assign o_valid = out_valid_r;
  assign o_first = out_first_r;
  assign o_last = out_last_r;
  assign o_column = column_r;
  assign o_saturated = saturated_r;

  // r rides along at the same latency
  adapt_iq_t r_pipe_r[LATENCY];

  always_ff @(posedge i_clk) begin
    r_pipe_r[0] <= i_r;
    for (int stage = 1; stage < LATENCY; stage++) begin
      r_pipe_r[stage] <= r_pipe_r[stage-1];
    end
  end

  assign o_r = r_pipe_r[LATENCY-1];

`ifndef SYNTHESIS
  for (genvar branch = 0; branch < MAX_BRANCHES; branch++) begin : g_sva_branch
    a_taps_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tap_valid_r |-> 32'(i_branch_cfg[branch].delay) + 32'(i_branch_cfg[branch].lag) <= MAX_TAP);
  end

  a_column_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_column));

  a_peak_before_columns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_last |-> !peak_abs_valid_r && !peak_pair_valid_r && !peak_sample_valid_r);

  a_power_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_pipe_r[X_DELAY-1] |-> power_s4_r[7].mantissa == '0 || power_s4_r[7].mantissa[MANTISSA_W-1]);
`endif

endmodule
