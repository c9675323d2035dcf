module ozk_norm_acc
  import ozk_pkg::*;
#(
    localparam int MANT_W = 24,
    localparam int MSB_W  = $clog2(NORM_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_valid,
    input adapt_pair_t i_pair,
    input logic i_flush,

    output logic o_done,
    output fp32_t o_norm,
    output logic o_zero,
    output logic [MSB_W-1:0] o_msb,
    output logic [MANT_W-1:0] o_mant
);

  localparam int LANES = 2;
  localparam int SQUARE_W = 2 * ADAPT_W;
  localparam int TERM_W = SQUARE_W - 2;
  localparam int LANE_SUM_W = TERM_W + 1;
  localparam int PAIR_SUM_W = TERM_W + 2;
  localparam int LOW_W = 32;
  localparam int HIGH_W = NORM_W - LOW_W;
  localparam int FRAC_W = MANT_W - 1;
  localparam int EXP_W = 8;
  localparam int EXP_BIAS = 127;
  localparam int FLUSH_DEPTH = 8;

  // squares, two LSBs dropped so a term fits 32 bits
  // verilator lint_off UNUSEDSIGNAL
  // the two LSBs of every square are dropped
  logic [SQUARE_W-1:0] square[LANES][2];
  // verilator lint_on UNUSEDSIGNAL
  logic [TERM_W-1:0] term_r[LANES][2];
  logic valid_1_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_square
    assign square[lane][0] = SQUARE_W'(i_pair[lane].i * i_pair[lane].i);
    assign square[lane][1] = SQUARE_W'(i_pair[lane].q * i_pair[lane].q);
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        term_r[lane][part] <= square[lane][part][SQUARE_W-1:2];
      end
    end
  end

  // lane sums
  logic [LANE_SUM_W-1:0] lane_sum_r[LANES];
  logic valid_2_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_sum_r[lane] <= LANE_SUM_W'(term_r[lane][0]) + LANE_SUM_W'(term_r[lane][1]);
    end
  end

  // pair sum
  logic [PAIR_SUM_W-1:0] pair_sum_r;
  logic valid_3_r;

  always_ff @(posedge i_clk) begin
    pair_sum_r <= PAIR_SUM_W'(lane_sum_r[0]) + PAIR_SUM_W'(lane_sum_r[1]);
  end

  // accumulate, low word first and its carry one clock later
  logic [LOW_W-1:0] low_r;
  logic carry_r;
  logic [PAIR_SUM_W-LOW_W-1:0] pair_high_r;
  logic [HIGH_W-1:0] high_r;
  logic [LOW_W:0] low_sum;

  assign low_sum = {1'b0, low_r} + {1'b0, pair_sum_r[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      low_r <= '0;
      carry_r <= 1'b0;
      pair_high_r <= '0;
      high_r <= '0;
    end else begin
      if (valid_3_r) begin
        low_r <= low_sum[LOW_W-1:0];
        carry_r <= low_sum[LOW_W];
        pair_high_r <= pair_sum_r[PAIR_SUM_W-1:LOW_W];
      end else begin
        carry_r <= 1'b0;
        pair_high_r <= '0;
      end
      high_r <= high_r + HIGH_W'(pair_high_r) + HIGH_W'(carry_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
    end
  end

  // flush marker behind the last pair
  logic [FLUSH_DEPTH-1:0] flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) flush_r <= '0;
    else flush_r <= {flush_r[FLUSH_DEPTH-2:0], i_flush};
  end

  // leading one
  logic [NORM_W-1:0] total;
  logic [NORM_W-1:0] total_r;
  logic [MSB_W-1:0] msb_r;
  logic zero_r;

  assign total = {high_r, low_r};

  always_ff @(posedge i_clk) begin
    total_r <= total;
    zero_r  <= total == '0;
    msb_r   <= '0;
    for (int bit_index = 0; bit_index < NORM_W; bit_index++) begin
      if (total[bit_index]) msb_r <= MSB_W'(bit_index);
    end
  end

  // mantissa, truncated
  // verilator lint_off UNUSEDSIGNAL
  // bits below the 24-bit mantissa are truncated
  logic [NORM_W+FRAC_W-1:0] aligned;
  // verilator lint_on UNUSEDSIGNAL

  assign aligned = {total_r, FRAC_W'(0)} >> msb_r;

  always_ff @(posedge i_clk) begin
    if (flush_r[FLUSH_DEPTH-2]) begin
      o_mant <= aligned[MANT_W-1:0];
      o_msb <= msb_r;
      o_zero <= zero_r;
      o_norm <= zero_r ? '0 : {1'b0, EXP_W'(EXP_BIAS - NORM_FRAC_BITS + int'(msb_r)), aligned[FRAC_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_done <= 1'b0;
    else o_done <= flush_r[FLUSH_DEPTH-2] && !i_clear;
  end

`ifndef SYNTHESIS
  // the flush must follow the last pair, with nothing behind it
  property p_flush_last;
    @(posedge i_clk) disable iff (!i_rst_n) |flush_r |-> !i_valid;
  endproperty
  a_flush_last :
  assert property (p_flush_last);
`endif

endmodule
