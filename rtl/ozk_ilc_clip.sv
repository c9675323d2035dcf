module ozk_ilc_clip
  import ozk_pkg::*;
#(
    parameter  int SIDE_W   = 1,
    localparam int LIMIT_W  = MAG_W + 1,
    localparam int ENERGY_W = 2 * ADAPT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic i_enable,
    input logic [LIMIT_W-1:0] i_limit,
    input logic [ENERGY_W-1:0] i_limit_sq,

    input logic i_valid,
    input adapt_iq_t i_sample,
    input logic [SIDE_W-1:0] i_side,

    output logic o_valid,
    output adapt_iq_t o_sample,
    output logic [SIDE_W-1:0] o_side
);

  localparam int LATENCY = 9;
  localparam int SQUARE_W = 2 * ADAPT_W;
  localparam int SHIFT_W = $clog2(ENERGY_W) - 1;
  localparam int BIN_W = 8;
  localparam int ROOT_W = 17;
  localparam int SCALE_W = 16;
  localparam int LIMIT_PRODUCT_W = LIMIT_W + ROOT_W;
  localparam int SCALE_SHIFT = 18;
  localparam int MAGNITUDE_W = ADAPT_W;
  localparam int SCALED_W = MAGNITUDE_W + SCALE_W;

  // stage carried values
  adapt_iq_t sample_r[LATENCY];
  logic enable_r[LATENCY];
  logic [SIDE_W-1:0] side_r[LATENCY];

  always_ff @(posedge i_clk) begin
    sample_r[0] <= i_sample;
    enable_r[0] <= i_enable;
    side_r[0]   <= i_side;
    for (int stage = 1; stage < LATENCY; stage++) begin
      sample_r[stage] <= sample_r[stage-1];
      enable_r[stage] <= enable_r[stage-1];
      side_r[stage]   <= side_r[stage-1];
    end
  end

  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_valid};
  end

  assign o_valid = valid_r[LATENCY-1];

  // squares
  logic [SQUARE_W-1:0] square_i_r;
  logic [SQUARE_W-1:0] square_q_r;

  always_ff @(posedge i_clk) begin
    square_i_r <= SQUARE_W'(i_sample.i * i_sample.i);
    square_q_r <= SQUARE_W'(i_sample.q * i_sample.q);
  end

  // magnitudes for the scaling stage
  logic [MAGNITUDE_W-1:0] magnitude_i_r[LATENCY-2];
  logic [MAGNITUDE_W-1:0] magnitude_q_r[LATENCY-2];

  always_ff @(posedge i_clk) begin
    magnitude_i_r[0] <= i_sample.i[ADAPT_W-1] ? MAGNITUDE_W'(-i_sample.i) : MAGNITUDE_W'(i_sample.i);
    magnitude_q_r[0] <= i_sample.q[ADAPT_W-1] ? MAGNITUDE_W'(-i_sample.q) : MAGNITUDE_W'(i_sample.q);
    for (int stage = 1; stage < LATENCY - 2; stage++) begin
      magnitude_i_r[stage] <= magnitude_i_r[stage-1];
      magnitude_q_r[stage] <= magnitude_q_r[stage-1];
    end
  end

  // power, |u| is below 2^18 so the sum fits
  logic [ENERGY_W-1:0] power_r;

  always_ff @(posedge i_clk) begin
    power_r <= square_i_r + square_q_r;
  end

  // over limit and half the leading zeros
  logic over_r;
  logic [SHIFT_W-1:0] half_zeros;
  logic [ENERGY_W-1:0] power_d_r;

  always_ff @(posedge i_clk) begin
    over_r <= enable_r[1] && power_r > i_limit_sq;
    half_zeros <= SHIFT_W'((ENERGY_W - 1) >> 1);
    for (int bit_index = 0; bit_index < ENERGY_W; bit_index++) begin
      if (power_r[bit_index]) half_zeros <= SHIFT_W'((ENERGY_W - 1 - bit_index) >> 1);
    end
    power_d_r <= power_r;
  end

  // table bin
  // verilator lint_off UNUSEDSIGNAL
  // the bin is the top 8 bits of the normalized power
  logic [ENERGY_W-1:0] power_norm;
  // verilator lint_on UNUSEDSIGNAL
  logic [BIN_W-1:0] bin_r;
  logic [SHIFT_W-1:0] half_zeros_r;
  logic over_d_r;

  assign power_norm = power_d_r << {half_zeros, 1'b0};

  always_ff @(posedge i_clk) begin
    bin_r <= power_norm[ENERGY_W-1-:BIN_W];
    half_zeros_r <= half_zeros;
    over_d_r <= over_r;
  end

  // reciprocal square root at the top of the bin
  logic [ROOT_W-1:0] root;
  logic [ROOT_W-1:0] root_r;
  logic [SHIFT_W-1:0] half_zeros_d_r;
  logic over_dd_r;

  ozk_ilc_rsqrt_table u_rsqrt_table (
      .i_index(bin_r),
      .o_value(root)
  );

  always_ff @(posedge i_clk) begin
    root_r <= root;
    half_zeros_d_r <= half_zeros_r;
    over_dd_r <= over_d_r;
  end

  // limit times root
  logic [LIMIT_PRODUCT_W-1:0] product_r;
  logic [SHIFT_W-1:0] half_zeros_dd_r;
  logic over_ddd_r;

  always_ff @(posedge i_clk) begin
    product_r <= i_limit * root_r;
    half_zeros_dd_r <= half_zeros_d_r;
    over_ddd_r <= over_dd_r;
  end

  // scale rounded down, below 1.0 because the sample is over the limit
  // verilator lint_off UNUSEDSIGNAL
  // only the scale bits of the shifted product are kept
  logic [LIMIT_PRODUCT_W-1:0] scale_full;
  // verilator lint_on UNUSEDSIGNAL
  logic [SCALE_W-1:0] scale_r;
  logic over_dddd_r;

  assign scale_full = (product_r << half_zeros_dd_r) >> SCALE_SHIFT;

  always_ff @(posedge i_clk) begin
    scale_r <= |scale_full[LIMIT_PRODUCT_W-1:SCALE_W] ? '1 : scale_full[SCALE_W-1:0];
    over_dddd_r <= over_ddd_r;
  end

  // scaled magnitudes
  // verilator lint_off UNUSEDSIGNAL
  // the low 16 bits of the scaled magnitude are truncated
  logic [SCALED_W-1:0] scaled_i_r;
  logic [SCALED_W-1:0] scaled_q_r;
  // verilator lint_on UNUSEDSIGNAL
  logic over_5_r;

  always_ff @(posedge i_clk) begin
    scaled_i_r <= magnitude_i_r[LATENCY-3] * scale_r;
    scaled_q_r <= magnitude_q_r[LATENCY-3] * scale_r;
    over_5_r   <= over_dddd_r;
  end

  // truncate toward zero and restore signs
  logic [MAGNITUDE_W-1:0] clipped_i;
  logic [MAGNITUDE_W-1:0] clipped_q;

  assign clipped_i = scaled_i_r[SCALED_W-1-:MAGNITUDE_W];
  assign clipped_q = scaled_q_r[SCALED_W-1-:MAGNITUDE_W];

  always_ff @(posedge i_clk) begin
    o_sample <= sample_r[LATENCY-2];
    if (over_5_r) begin
      o_sample.i <= sample_r[LATENCY-2].i[ADAPT_W-1] ? -clipped_i : clipped_i;
      o_sample.q <= sample_r[LATENCY-2].q[ADAPT_W-1] ? -clipped_q : clipped_q;
    end
  end

  assign o_side = side_r[LATENCY-1];

`ifndef SYNTHESIS
  logic over_out_r;
  logic [ENERGY_W-1:0] limit_sq_r;

  always_ff @(posedge i_clk) begin
    over_out_r <= over_5_r;
    limit_sq_r <= i_limit_sq;
  end

  // clipped output never above the limit
  property p_clip_within_limit;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && over_out_r |->
      ENERGY_W'(o_sample.i * o_sample.i) + ENERGY_W'(o_sample.q * o_sample.q) <= limit_sq_r;
  endproperty
  a_clip_within_limit :
  assert property (p_clip_within_limit);
`endif

endmodule
