module ozk_obs_gain
  import ozk_pkg::*;
(
    input logic i_clk,

    input logic i_load,
    input logic signed [ALIGN_GAIN_W-1:0] i_gain_i,
    input logic signed [ALIGN_GAIN_W-1:0] i_gain_q,

    input  logic signed [1:0][1:0][ADAPT_W-1:0] i_pair,
    output adapt_pair_t                         o_pair
);

  localparam int GAIN_FRAC = 18;
  localparam int MANTISSA_W = 14;
  localparam int SCALE_W = 4;
  localparam int MUL_W = ADAPT_W + MANTISSA_W;
  localparam int DIFF_W = MUL_W + 1;
  localparam int HALF_W = DIFF_W - 6;
  localparam int LANES = 2;
  localparam int I = 1;
  localparam int Q = 0;

  // The gain is cut to a 14-bit mantissa and a shift, so every product in
  // the stream stays within an 18x14 multiplier.
  logic signed [ALIGN_GAIN_W-1:0] gain_i_r;
  logic signed [ALIGN_GAIN_W-1:0] gain_q_r;
  logic [ALIGN_GAIN_W-1:0] magnitude;
  logic [SCALE_W-1:0] scale;
  logic signed [MANTISSA_W-1:0] mant_i_r;
  logic signed [MANTISSA_W-1:0] mant_q_r;
  logic [SCALE_W:0] shift_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      gain_i_r <= i_gain_i;
      gain_q_r <= i_gain_q;
    end
  end

  assign magnitude = (gain_i_r < 0 ? ~gain_i_r : gain_i_r) | (gain_q_r < 0 ? ~gain_q_r : gain_q_r);

  always_comb begin
    scale = '0;
    for (int bit_index = MANTISSA_W - 1; bit_index < ALIGN_GAIN_W; bit_index++) begin
      if (magnitude[bit_index]) begin
        scale = SCALE_W'(bit_index - (MANTISSA_W - 2));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mant_i_r <= MANTISSA_W'(gain_i_r >>> scale);
    mant_q_r <= MANTISSA_W'(gain_q_r >>> scale);
    shift_r  <= (SCALE_W + 1)'(GAIN_FRAC - 1) - (SCALE_W + 1)'(scale);
  end

  // complex products
  logic signed [MUL_W-1:0] ii_r[LANES];
  logic signed [MUL_W-1:0] qq_r[LANES];
  logic signed [MUL_W-1:0] iq_r[LANES];
  logic signed [MUL_W-1:0] qi_r[LANES];
  logic signed [DIFF_W-1:0] re_r[LANES];
  logic signed [DIFF_W-1:0] im_r[LANES];
  logic signed [HALF_W-1:0] re_half_r[LANES];
  logic signed [HALF_W-1:0] im_half_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      ii_r[lane] <= $signed(i_pair[lane][I]) * mant_i_r;
      qq_r[lane] <= $signed(i_pair[lane][Q]) * mant_q_r;
      iq_r[lane] <= $signed(i_pair[lane][I]) * mant_q_r;
      qi_r[lane] <= $signed(i_pair[lane][Q]) * mant_i_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      re_r[lane] <= DIFF_W'(ii_r[lane]) - DIFF_W'(qq_r[lane]);
      im_r[lane] <= DIFF_W'(iq_r[lane]) + DIFF_W'(qi_r[lane]);
    end
  end

  // shift leaving one bit for the rounding
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      re_half_r[lane] <= HALF_W'(re_r[lane] >>> shift_r);
      im_half_r[lane] <= HALF_W'(im_r[lane] >>> shift_r);
    end
  end

  // saturate where the bits above the output are not all copies of its sign
  function automatic adapt_sample_t round_saturate(logic signed [HALF_W-1:0] value);
    logic signed [HALF_W-1:0] rounded;
    rounded = (value + HALF_W'(1)) >>> 1;
    if (rounded[HALF_W-1:ADAPT_W-1] == '0 || rounded[HALF_W-1:ADAPT_W-1] == '1) begin
      return ADAPT_W'(rounded);
    end
    return {rounded[HALF_W-1], {(ADAPT_W - 1) {~rounded[HALF_W-1]}}};
  endfunction

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_pair[lane].i <= round_saturate(re_half_r[lane]);
      o_pair[lane].q <= round_saturate(im_half_r[lane]);
    end
  end

endmodule
