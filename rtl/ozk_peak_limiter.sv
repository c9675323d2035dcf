module ozk_peak_limiter
  import ozk_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  pair_t i_pair,
    input  mag_t  i_limit,
    output logic  o_valid,
    output pair_t o_pair,
    output logic  o_guard_hit
);

  localparam int LANES = 2;
  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int LIMIT_SQ_W = 2 * MAG_W;
  localparam int SHIFT_W = 4;
  localparam int PAIRS = SQUARE_W / 2;
  localparam int INDEX_W = 8;
  localparam int RSQ_W = 17;
  localparam int RSQ_FIRST = 64;
  localparam int RSQ_NUMERATOR_LOG2 = 40;
  localparam int SCALE_W = 16;
  localparam int SCALE_PRODUCT_W = MAG_W + RSQ_W;
  localparam int SCALE_SHIFT_W = SHIFT_W + 1;
  localparam int SCALED_W = SAMPLE_W + SCALE_W + 1;
  localparam logic [15:0] GUARD_FACTOR = 16'd46340;
  localparam int GUARD_PRODUCT_W = MAG_W + $bits(GUARD_FACTOR);

  typedef logic [SQUARE_W-1:0] power_t;
  typedef logic signed [SAMPLE_W:0] wide_sample_t;

  // reciprocal square root table, floor(2^20 / sqrt(j + 1)) for j = 64 to 255
  function automatic logic [RSQ_W-1:0] rsq_value(int j);
    logic [63:0] trial;
    logic [RSQ_W-1:0] root;
    root = '0;
    for (int bit_index = RSQ_W - 1; bit_index >= 0; bit_index--) begin
      trial = 64'(root) | (64'd1 << bit_index);
      if (trial * trial * 64'(j + 1) <= (64'd1 << RSQ_NUMERATOR_LOG2)) root = RSQ_W'(trial);
    end
    return root;
  endfunction

  // split on the index MSB so that each half stays under the synthesis memory size limit
  logic [RSQ_W-1:0] rsq_low [  RSQ_FIRST];
  logic [RSQ_W-1:0] rsq_high[2*RSQ_FIRST];

  for (genvar entry = 0; entry < RSQ_FIRST; entry++) begin : g_rsq_low
    localparam logic [RSQ_W-1:0] VALUE = rsq_value(entry + RSQ_FIRST);
    assign rsq_low[entry] = VALUE;
  end

  for (genvar entry = 0; entry < 2 * RSQ_FIRST; entry++) begin : g_rsq_high
    localparam logic [RSQ_W-1:0] VALUE = rsq_value(entry + 2 * RSQ_FIRST);
    assign rsq_high[entry] = VALUE;
  end

  function automatic logic [SHIFT_W-1:0] pair_shift(power_t value);
    logic [SHIFT_W-1:0] shift;
    shift = SHIFT_W'(PAIRS - 1);
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (value[2*pair+:2] != '0) shift = SHIFT_W'(PAIRS - 1 - pair);
    end
    return shift;
  endfunction

  logic valid_r[1:LIMITER_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= LIMITER_LATENCY; stage++) valid_r[stage] <= 1'b0;
    end else begin
      valid_r[1] <= i_valid;
      for (int stage = 2; stage <= LIMITER_LATENCY; stage++) valid_r[stage] <= valid_r[stage-1];
    end
  end

  // squares, limit sampled at entry
  pair_t y1_r;
  mag_t limit1_r;
  logic [LIMIT_SQ_W-1:0] limit_sq1_r;
  power_t square_i1_r[LANES];
  power_t square_q1_r[LANES];

  always_ff @(posedge i_clk) begin
    y1_r <= i_pair;
    limit1_r <= i_limit;
    limit_sq1_r <= i_limit * i_limit;
    for (int lane = 0; lane < LANES; lane++) begin
      square_i1_r[lane] <= unsigned'(SQUARE_W'(i_pair[lane].i) * SQUARE_W'(i_pair[lane].i));
      square_q1_r[lane] <= unsigned'(SQUARE_W'(i_pair[lane].q) * SQUARE_W'(i_pair[lane].q));
    end
  end

  // power, over-limit test and normalizing shift
  pair_t y2_r;
  mag_t limit2_r;
  power_t power2_r[LANES];
  logic over2_r[LANES];
  logic [SHIFT_W-1:0] shift2_r[LANES];
  power_t power[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) power[lane] = square_i1_r[lane] + square_q1_r[lane];
  end

  always_ff @(posedge i_clk) begin
    y2_r <= y1_r;
    limit2_r <= limit1_r;
    for (int lane = 0; lane < LANES; lane++) begin
      power2_r[lane] <= power[lane];
      over2_r[lane]  <= power[lane] > limit_sq1_r;
      shift2_r[lane] <= pair_shift(power[lane]);
    end
  end

  // table read
  pair_t y3_r;
  mag_t limit3_r;
  logic over3_r[LANES];
  logic [SHIFT_W-1:0] shift3_r[LANES];
  logic [RSQ_W-1:0] rsq3_r[LANES];
  logic [INDEX_W-1:0] table_index[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      power_t normalized;
      normalized = power2_r[lane] << {shift2_r[lane], 1'b0};
      table_index[lane] = INDEX_W'(normalized >> (SQUARE_W - INDEX_W));
    end
  end

  always_ff @(posedge i_clk) begin
    y3_r <= y2_r;
    limit3_r <= limit2_r;
    for (int lane = 0; lane < LANES; lane++) begin
      over3_r[lane]  <= over2_r[lane];
      shift3_r[lane] <= shift2_r[lane];
      if (table_index[lane][INDEX_W-1]) rsq3_r[lane] <= rsq_high[table_index[lane][INDEX_W-2:0]];
      else rsq3_r[lane] <= rsq_low[table_index[lane][INDEX_W-3:0]];
    end
  end

  // scale (LIM * R << e) >> 16, done as one right shift
  pair_t y4_r;
  logic over4_r[LANES];
  logic [SCALE_W-1:0] scale4_r[LANES];
  logic [SCALE_PRODUCT_W-1:0] scale_product[LANES];
  logic [SCALE_PRODUCT_W-1:0] scale_full[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SCALE_SHIFT_W-1:0] right_shift;
      right_shift = SCALE_SHIFT_W'(SCALE_W) - SCALE_SHIFT_W'(shift3_r[lane]);
      scale_product[lane] = SCALE_PRODUCT_W'(limit3_r) * SCALE_PRODUCT_W'(rsq3_r[lane]);
      scale_full[lane] = scale_product[lane] >> right_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    y4_r <= y3_r;
    for (int lane = 0; lane < LANES; lane++) begin
      over4_r[lane]  <= over3_r[lane];
      scale4_r[lane] <= SCALE_W'(scale_full[lane]);
    end
  end

  // scaled sample, truncated toward zero
  function automatic sample_t scale_sample(sample_t sample, logic [SCALE_W-1:0] scale);
    logic signed [SCALED_W-1:0] scaled;
    logic signed [SCALED_W-1:0] bias;
    bias   = (sample < 0) ? SCALED_W'(2 ** SCALE_W - 1) : '0;
    scaled = sample * $signed({1'b0, scale}) + bias;
    return sample_t'(scaled >>> SCALE_W);
  endfunction

  pair_t z5_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (over4_r[lane]) begin
        z5_r[lane].i <= scale_sample(y4_r[lane].i, scale4_r[lane]);
        z5_r[lane].q <= scale_sample(y4_r[lane].q, scale4_r[lane]);
      end else begin
        z5_r[lane] <= y4_r[lane];
      end
    end
  end

  // guard squares, limit sampled again from the live register
  pair_t z6_r;
  mag_t limit6_r;
  logic [LIMIT_SQ_W-1:0] limit_sq6_r;
  logic [MAG_W-1:0] clamp6_r;
  power_t square_i6_r[LANES];
  power_t square_q6_r[LANES];
  logic [GUARD_PRODUCT_W-1:0] clamp_product;

  assign clamp_product = GUARD_PRODUCT_W'(i_limit) * GUARD_PRODUCT_W'(GUARD_FACTOR);

  always_ff @(posedge i_clk) begin
    z6_r <= z5_r;
    limit6_r <= i_limit;
    limit_sq6_r <= i_limit * i_limit;
    clamp6_r <= MAG_W'(clamp_product >> (GUARD_PRODUCT_W - MAG_W));
    for (int lane = 0; lane < LANES; lane++) begin
      square_i6_r[lane] <= unsigned'(SQUARE_W'(z5_r[lane].i) * SQUARE_W'(z5_r[lane].i));
      square_q6_r[lane] <= unsigned'(SQUARE_W'(z5_r[lane].q) * SQUARE_W'(z5_r[lane].q));
    end
  end

  // guard compare
  pair_t z7_r;
  mag_t limit7_r;
  logic [MAG_W-1:0] clamp7_r;
  logic hit7_r[LANES];

  always_ff @(posedge i_clk) begin
    z7_r <= z6_r;
    limit7_r <= limit6_r;
    clamp7_r <= clamp6_r;
    for (int lane = 0; lane < LANES; lane++) begin
      hit7_r[lane] <= (square_i6_r[lane] + square_q6_r[lane]) > limit_sq6_r;
    end
  end

  // clamp into the inscribed square, output register
  function automatic sample_t clamp(sample_t value, logic [MAG_W-1:0] bound);
    wide_sample_t wide;
    wide_sample_t high;
    sample_t result;
    wide = wide_sample_t'(value);
    high = wide_sample_t'(bound);
    if (wide > high) result = sample_t'(high);
    else if (wide < -high) result = sample_t'(-high);
    else result = value;
    return result;
  endfunction

  pair_t guarded;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (hit7_r[lane]) begin
        guarded[lane].i = clamp(z7_r[lane].i, clamp7_r);
        guarded[lane].q = clamp(z7_r[lane].q, clamp7_r);
      end else begin
        guarded[lane] = z7_r[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pair      <= '0;
      o_guard_hit <= 1'b0;
    end else begin
      o_pair      <= valid_r[LIMITER_LATENCY-1] ? guarded : '0;
      o_guard_hit <= valid_r[LIMITER_LATENCY-1] && (hit7_r[0] || hit7_r[1]);
    end
  end

  assign o_valid = valid_r[LIMITER_LATENCY];

  // verilog_format: off
`ifndef SYNTHESIS
  mag_t limit_out_r;
  logic valid_in_r[1:LIMITER_LATENCY];
  logic [LIMIT_SQ_W:0] out_power[LANES];
  logic [LIMIT_SQ_W:0] out_limit_sq;

  always_ff @(posedge i_clk) begin
    limit_out_r <= limit7_r;
    if (!i_rst_n) begin
      for (int stage = 1; stage <= LIMITER_LATENCY; stage++) valid_in_r[stage] <= 1'b0;
    end else begin
      valid_in_r[1] <= i_valid;
      for (int stage = 2; stage <= LIMITER_LATENCY; stage++) begin
        valid_in_r[stage] <= valid_in_r[stage-1];
      end
    end
  end

  always_comb begin
    out_limit_sq = (LIMIT_SQ_W + 1)'(limit_out_r) * (LIMIT_SQ_W + 1)'(limit_out_r);
    for (int lane = 0; lane < LANES; lane++) begin
      out_power[lane] = (LIMIT_SQ_W + 1)'(SQUARE_W'(o_pair[lane].i) * SQUARE_W'(o_pair[lane].i))
                      + (LIMIT_SQ_W + 1)'(SQUARE_W'(o_pair[lane].q) * SQUARE_W'(o_pair[lane].q));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_output_within_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> out_power[lane] <= out_limit_sq);

    a_scale_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[3] && over3_r[lane] |-> scale_full[lane] < 2 ** SCALE_W);
  end

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid == valid_in_r[LIMITER_LATENCY]);

  a_zero_when_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_pair == '0 && !o_guard_hit);
`endif
// verilog_format: on

endmodule
