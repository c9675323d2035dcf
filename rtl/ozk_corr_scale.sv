module ozk_corr_scale
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_start,
    input  mag_t                    i_peak,
    input  coeff_map_t [COEFFS-1:0] i_coeff_map,
    output logic                    o_done,
    output col_shift_t [COEFFS-1:0] o_col_shift
);

  localparam int POWERS = 1 << POWER_W;
  localparam int INDEX_W = 5;
  localparam int LOG_FRAC = 6;
  localparam int LEADING_W = $clog2(MAG_W + 1);
  localparam int LOG_W = LEADING_W + LOG_FRAC + 1;
  localparam int SCALED_W = LOG_W + 4;
  localparam int STAGES = 5;
  localparam logic signed [SCALED_W-1:0] SHIFT_LIMIT = SCALED_W'(2 ** (COL_SHIFT_W - 1) - 1);
  localparam col_shift_t SHIFT_MAX = col_shift_t'(2 ** (COL_SHIFT_W - 1) - 1);

  // ceil(64 * log2(1 + (k + 1) / 32)), an upper bound of log2 over each bin
  localparam logic [LOG_FRAC:0] LOG_TABLE[2**INDEX_W] = '{
      7'd3,
      7'd6,
      7'd9,
      7'd11,
      7'd14,
      7'd16,
      7'd19,
      7'd21,
      7'd23,
      7'd26,
      7'd28,
      7'd30,
      7'd32,
      7'd34,
      7'd36,
      7'd38,
      7'd40,
      7'd42,
      7'd44,
      7'd45,
      7'd47,
      7'd49,
      7'd51,
      7'd52,
      7'd54,
      7'd55,
      7'd57,
      7'd59,
      7'd60,
      7'd62,
      7'd63,
      7'd64
  };

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_start};
    end
  end

  // leading one and the five bits below it
  logic [LEADING_W-1:0] leading;
  logic [INDEX_W-1:0] index;
  logic zero_r;
  logic [LEADING_W-1:0] leading_r;
  logic [INDEX_W-1:0] index_r;

  always_comb begin
    leading = LEADING_W'(MAG_W);
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (i_peak[bit_index]) leading = LEADING_W'(MAG_W - 1 - bit_index);
    end
    index = INDEX_W'((i_peak << leading) >> (MAG_W - 1 - INDEX_W));
  end

  always_ff @(posedge i_clk) begin
    zero_r <= i_peak == '0;
    leading_r <= leading;
    index_r <= index;
  end

  // -log2(peak / 32768) rounded down to 2^-6
  logic zero_log_r;
  logic signed [LOG_W-1:0] minus_log_r;

  always_ff @(posedge i_clk) begin
    zero_log_r  <= zero_r;
    minus_log_r <= $signed({1'b0, leading_r, LOG_FRAC'(0)}) - $signed(LOG_W'(LOG_TABLE[index_r]));
  end

  // times 2p + 1, constants of at most two adds
  logic zero_product_r;
  logic signed [SCALED_W-1:0] product_r[POWERS];

  always_ff @(posedge i_clk) begin
    zero_product_r <= zero_log_r;
    for (int power = 0; power < POWERS; power++) begin
      product_r[power] <= SCALED_W'(minus_log_r) * SCALED_W'(2 * power + 1);
    end
  end

  // floor to an integer exponent, clamped at the top of its range
  col_shift_t power_shift_r[POWERS];

  always_ff @(posedge i_clk) begin
    for (int power = 0; power < POWERS; power++) begin
      if (zero_product_r || (product_r[power] >>> LOG_FRAC) > SHIFT_LIMIT) begin
        power_shift_r[power] <= SHIFT_MAX;
      end else begin
        power_shift_r[power] <= col_shift_t'(product_r[power] >>> LOG_FRAC);
      end
    end
  end

  // one exponent per coefficient
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_col_shift <= '0;
    end else if (valid_r[STAGES-2]) begin
      for (int coeff = 0; coeff < COEFFS; coeff++) begin
        o_col_shift[coeff] <= power_shift_r[i_coeff_map[coeff].power];
      end
    end
  end

  assign o_done = valid_r[STAGES-1];

`ifndef SYNTHESIS
  a_start_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> valid_r[STAGES-2:0] == '0);
`endif

endmodule
