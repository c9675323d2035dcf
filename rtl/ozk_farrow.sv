module ozk_farrow
  import ozk_farrow_pkg::*;
#(
    parameter int IN_W  = 17,
    parameter int OUT_W = 18
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_load,
    input  logic        i_fine,
    // the three lowest bits of the fraction are below the resolution of the taps
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] i_frac,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_ready,

    input  logic signed [FARROW_TAPS:0][1:0][ IN_W-1:0] i_window,
    output logic signed [          1:0][1:0][OUT_W-1:0] o_pair
);

  localparam int MU_W = 13;
  localparam int TAP_W = 16;
  localparam int TAP_FRAC = TAP_W - 1;
  localparam int TAP_DROP = FARROW_COEFF_FRAC - TAP_FRAC;
  localparam int COARSE_FRAC = 13;
  localparam int COARSE_LOW = TAP_FRAC - COARSE_FRAC;
  localparam int PRODUCT_W = IN_W + TAP_W;
  localparam int TRIM = 6;
  localparam int TERM_W = PRODUCT_W - TRIM;
  localparam int SUM_W = TERM_W + 3;
  localparam int OUT_SHIFT = TAP_FRAC - TRIM;
  localparam int TAP_INDEX_W = $clog2(FARROW_TAPS);
  localparam int POWER_W = $clog2(FARROW_ORDER + 1);
  localparam int LANES = 2;
  localparam int PARTS = 2;

  // taps from the fraction by Horner's rule, one multiply every other clock
  localparam int GUARD = 3;
  localparam int ACC_W = FARROW_COEFF_W + GUARD;
  localparam int ROUND_DROP = TAP_DROP + GUARD;
  localparam int RESIDUAL_W = ROUND_DROP + COARSE_LOW;

  logic busy_r;
  logic multiply_r;
  logic [TAP_INDEX_W-1:0] tap_r;
  logic [POWER_W-1:0] power_r;
  logic [MU_W-1:0] mu_r;
  logic fine_r;
  logic signed [ACC_W-1:0] acc_r;
  logic signed [ACC_W+MU_W:0] horner_r;
  logic signed [ACC_W-1:0] horner_step;
  logic signed [ACC_W-1:0] horner_sum;
  logic signed [ACC_W-1:0] tap_sum;
  logic signed [TAP_W-1:0] taps_r[FARROW_TAPS];
  logic signed [TAP_W-1:0] tap_round;
  logic [RESIDUAL_W-1:0] residual_r;
  logic [ACC_W-1:0] guard_mask_r;
  logic [TAP_W-1:0] tap_mask_r;

  // Taps are held in Q1.15. A coarse tap follows the Q2.16 steps that the
  // conditioned stream is specified with, so the guard bits are cleared after
  // every step, and it is rounded to Q2.13 with its two lowest bits clear.
  // A fine tap for the refinement probes keeps the guard bits and passes its
  // rounding remainder on to the next tap. Each set then sums to within half
  // an LSB of its polynomial, and the three probes keep the same gain.
  assign horner_step = ACC_W'(horner_r >>> MU_W) & guard_mask_r;
  assign horner_sum  = horner_step + (ACC_W'(FARROW_COEFF[tap_r][power_r]) <<< GUARD);
  assign tap_sum     = horner_sum + ACC_W'(residual_r);
  assign tap_round   = TAP_W'(tap_sum >>> ROUND_DROP) & tap_mask_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      fine_r <= i_fine;
      guard_mask_r <= i_fine ? '1 : ~ACC_W'((1 << GUARD) - 1);
      tap_mask_r <= i_fine ? '1 : ~TAP_W'((1 << COARSE_LOW) - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      residual_r <= RESIDUAL_W'(1 << (i_fine ? ROUND_DROP - 1 : RESIDUAL_W - 1));
    end else if (busy_r && !multiply_r && power_r == '0 && fine_r) begin
      residual_r <= RESIDUAL_W'(tap_sum[ROUND_DROP-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      o_ready <= 1'b0;
      multiply_r <= 1'b0;
      tap_r <= '0;
      power_r <= '0;
    end else if (i_load) begin
      busy_r <= 1'b1;
      o_ready <= 1'b0;
      multiply_r <= 1'b1;
      tap_r <= '0;
      power_r <= POWER_W'(FARROW_ORDER - 1);
    end else if (busy_r) begin
      multiply_r <= !multiply_r;
      if (!multiply_r) begin
        if (power_r != '0) begin
          power_r <= power_r - POWER_W'(1);
        end else if (tap_r == TAP_INDEX_W'(FARROW_TAPS - 1)) begin
          busy_r  <= 1'b0;
          o_ready <= 1'b1;
        end else begin
          tap_r   <= tap_r + TAP_INDEX_W'(1);
          power_r <= POWER_W'(FARROW_ORDER - 1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      mu_r  <= i_frac[15-:MU_W];
      acc_r <= ACC_W'(FARROW_COEFF[0][FARROW_ORDER]) <<< GUARD;
    end else if (busy_r && multiply_r) begin
      horner_r <= acc_r * $signed({1'b0, mu_r});
    end else if (busy_r) begin
      if (power_r != '0) begin
        acc_r <= horner_sum;
      end else begin
        taps_r[tap_r] <= tap_round;
        if (tap_r != TAP_INDEX_W'(FARROW_TAPS - 1)) begin
          acc_r <= ACC_W'(FARROW_COEFF[tap_r+1][FARROW_ORDER]) <<< GUARD;
        end
      end
    end
  end

  // Each 17x16 product is split at the sample LSB into a 16x16 product and a
  // tap selected by that bit, which are added back in the next stage. The
  // product is trimmed there, with the tap halved so that the add stays
  // within 32 bits.
  localparam int HIGH_W = IN_W - 1;
  localparam int SPLIT_W = HIGH_W + TAP_W;

  logic signed [SPLIT_W-1:0] high_product_r[LANES][PARTS][FARROW_TAPS];
  logic signed [TAP_W-1:0] low_tap_r[LANES][PARTS][FARROW_TAPS];
  logic signed [TERM_W-1:0] term_r[LANES][PARTS][FARROW_TAPS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        for (int k = 0; k < FARROW_TAPS; k++) begin
          high_product_r[lane][part][k] <= $signed(i_window[lane+k][part][IN_W-1:1]) * taps_r[k];
          low_tap_r[lane][part][k] <= i_window[lane+k][part][0] ? taps_r[k] : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        for (int k = 0; k < FARROW_TAPS; k++) begin
          term_r[lane][part][k] <= TERM_W'((high_product_r[lane][part][k]
              + SPLIT_W'(low_tap_r[lane][part][k] >>> 1)) >>> (TRIM - 1));
        end
      end
    end
  end

  // sum of six terms over two stages, with the rounding constant in the first
  localparam int HALF = FARROW_TAPS / 2;
  localparam int PAIR_W = TERM_W + 2;
  localparam int KEEP_W = SUM_W - OUT_SHIFT;
  logic signed [PAIR_W-1:0] pair_sum_r[LANES][PARTS][HALF];
  logic signed [SUM_W-1:0] sum_r[LANES][PARTS];
  logic signed [KEEP_W-1:0] rounded[LANES][PARTS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        for (int h = 0; h < HALF; h++) begin
          pair_sum_r[lane][part][h] <= PAIR_W'(term_r[lane][part][2*h])
              + PAIR_W'(term_r[lane][part][2*h+1]) + (h == 0 ? PAIR_W'(1 << (OUT_SHIFT - 1)) : '0);
        end
        sum_r[lane][part] <= SUM_W'(pair_sum_r[lane][part][0]) + SUM_W'(pair_sum_r[lane][part][1])
            + SUM_W'(pair_sum_r[lane][part][2]);
      end
    end
  end

  // saturate where the bits above the output are not all copies of its sign
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        rounded[lane][part] = KEEP_W'(sum_r[lane][part] >>> OUT_SHIFT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        if (rounded[lane][part][KEEP_W-1:OUT_W-1] == '0
            || rounded[lane][part][KEEP_W-1:OUT_W-1] == '1) begin
          o_pair[lane][part] <= OUT_W'(rounded[lane][part]);
        end else begin
          o_pair[lane][part] <= {
            rounded[lane][part][KEEP_W-1], {(OUT_W - 1) {~rounded[lane][part][KEEP_W-1]}}
          };
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !busy_r);
`endif

endmodule
