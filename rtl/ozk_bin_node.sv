module ozk_bin_node
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_track,
    input bin_acc_t i_acc,
    input logic [BIN_SLOPE_W-1:0] i_slope,
    input logic signed [ADAPT_W-1:0] i_mu,
    input lut_entry_t i_live,

    output logic o_busy,
    output logic o_done,
    output logic o_filled,
    output lut_entry_t o_value,
    output logic o_saturated
);

  localparam int NUM_W = 42;
  localparam int DEN_W = 24;
  localparam int SHIFT_W = 6;
  localparam int MAGNITUDE_W = BIN_ACC_W;
  localparam int FIT_SHIFT = LUT_FRAC_BITS;
  localparam int TRACK_SHIFT = ADAPT_W - 1;
  localparam int WIDE_W = MAGNITUDE_W + TRACK_SHIFT;
  localparam int RATIO_W = ADAPT_W;
  localparam int COMPONENTS = 2;

  // a node with less weight than one full sample at node 1 is empty
  localparam logic signed [BIN_ACC_W-1:0] FILL_MIN = BIN_ACC_W'(1) <<< 27;

  localparam logic [NUM_W-1:0] NUM_MAX = '1;
  localparam logic [NUM_W:0] FIT_LIMIT = (NUM_W + 1)'(2 ** (LUT_W - 1) - 1);
  localparam logic [NUM_W:0] TRACK_LIMIT = (NUM_W + 1)'(2 ** (RATIO_W - 1) - 1);

  // slope Q3.13 and mu Q2.16 bring the ratio Q1.17 to Q3.13
  localparam int SLOPE_SHIFT = LUT_FRAC_BITS;
  localparam int MU_SHIFT = (ADAPT_W - 1) + (ADAPT_W - 2) - LUT_FRAC_BITS;
  localparam int SLOPE_PRODUCT_W = RATIO_W + BIN_SLOPE_W + 1;
  localparam int MU_PRODUCT_W = 2 * ADAPT_W;
  localparam int STEP_MAX = 2 ** (ADAPT_W - 1) - 1;
  localparam int STEP_MIN = -(2 ** (ADAPT_W - 1));
  localparam int LUT_MAX = 2 ** (LUT_W - 1) - 1;
  localparam int LUT_MIN = -(2 ** (LUT_W - 1));

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_NORMALIZE,
    STEP_SHIFT,
    STEP_DIVIDE,
    STEP_WAIT,
    STEP_ROUND,
    STEP_SIGN,
    STEP_FIT,
    STEP_SLOPE,
    STEP_SCALE,
    STEP_MU,
    STEP_CHANGE,
    STEP_UPDATE
  } step_e;

  step_e step_r;
  logic track_r;
  bin_acc_t acc_r;
  logic [BIN_SLOPE_W-1:0] slope_r;
  logic signed [ADAPT_W-1:0] mu_r;
  lut_entry_t live_r;
  logic [SHIFT_W-1:0] shift_r;
  logic [COMPONENTS-1:0] negative_r;
  logic [MAGNITUDE_W-1:0] magnitude_r[COMPONENTS];
  logic [DEN_W-1:0] divisor_r;
  logic [WIDE_W-1:0] scaled_r[COMPONENTS];
  logic [NUM_W-1:0] dividend[COMPONENTS];
  logic [NUM_W-1:0] quotient[COMPONENTS];
  logic [COMPONENTS-1:0] divider_busy;
  logic [COMPONENTS-1:0] divider_done;
  logic [COMPONENTS-1:0] ratio_saturated_r;
  logic signed [RATIO_W-1:0] ratio_r[COMPONENTS];
  logic signed [SLOPE_PRODUCT_W-1:0] slope_product_r[COMPONENTS];
  logic signed [RATIO_W-1:0] step_value_r[COMPONENTS];
  logic signed [MU_PRODUCT_W-1:0] mu_product_r[COMPONENTS];
  logic signed [LUT_W:0] change_r[COMPONENTS];
  logic signed [RATIO_W-1:0] clamped_r[COMPONENTS];

  function automatic logic [SHIFT_W-1:0] normalize_shift(logic signed [BIN_ACC_W-1:0] value);
    logic [SHIFT_W-1:0] length;
    length = '0;
    for (int k = 0; k < BIN_ACC_W; k++) begin
      if (value[k]) length = SHIFT_W'(k + 1);
    end
    return length > SHIFT_W'(DEN_W) ? length - SHIFT_W'(DEN_W) : '0;
  endfunction

  function automatic logic [MAGNITUDE_W-1:0] magnitude(logic signed [BIN_ACC_W-1:0] value);
    return value < 0 ? unsigned'(-value) : unsigned'(value);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // step and mu keep the change within 2^14, so its upper bits repeat the sign
  function automatic logic signed [LUT_W:0] rounded_change(logic signed [MU_PRODUCT_W-1:0] product);
    logic signed [MU_PRODUCT_W-1:0] change;
    change = (product + MU_PRODUCT_W'(1 << (MU_SHIFT - 1))) >>> MU_SHIFT;
    return change[LUT_W:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic signed [LUT_W+1:0] updated(lut_value_t live,
                                                      logic signed [LUT_W:0] change);
    return (LUT_W + 2)'(live) + (LUT_W + 2)'(change);
  endfunction

  function automatic lut_value_t saturate(logic signed [LUT_W+1:0] value);
    if (value > (LUT_W + 2)'(LUT_MAX)) return LUT_W'(LUT_MAX);
    if (value < (LUT_W + 2)'(LUT_MIN)) return LUT_W'(LUT_MIN);
    return LUT_W'(value);
  endfunction

  function automatic logic saturates(logic signed [LUT_W+1:0] value);
    return value > (LUT_W + 2)'(LUT_MAX) || value < (LUT_W + 2)'(LUT_MIN);
  endfunction

  function automatic logic signed [RATIO_W-1:0] clamp_step(
      logic signed [SLOPE_PRODUCT_W-1:0] value);
    logic signed [SLOPE_PRODUCT_W-1:0] rounded;
    rounded = (value + SLOPE_PRODUCT_W'(1 << (SLOPE_SHIFT - 1))) >>> SLOPE_SHIFT;
    if (rounded > SLOPE_PRODUCT_W'(STEP_MAX)) return RATIO_W'(STEP_MAX);
    if (rounded < SLOPE_PRODUCT_W'(STEP_MIN)) return RATIO_W'(STEP_MIN);
    return RATIO_W'(rounded);
  endfunction

  // sequence of one node
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
      o_done <= 1'b0;
    end else begin
      o_done <= 1'b0;
      case (step_r)
        STEP_IDLE: if (i_start) step_r <= STEP_NORMALIZE;
        STEP_NORMALIZE: begin
          if (acc_r.power < FILL_MIN) begin
            step_r <= STEP_IDLE;
            o_done <= 1'b1;
          end else begin
            step_r <= STEP_SHIFT;
          end
        end
        STEP_SHIFT: step_r <= STEP_DIVIDE;
        STEP_DIVIDE: step_r <= STEP_WAIT;
        STEP_WAIT: if (divider_done[0]) step_r <= STEP_ROUND;
        STEP_ROUND: step_r <= STEP_SIGN;
        STEP_SIGN: step_r <= track_r ? STEP_SLOPE : STEP_FIT;
        STEP_SLOPE: step_r <= STEP_SCALE;
        STEP_SCALE: step_r <= STEP_MU;
        STEP_MU: step_r <= STEP_CHANGE;
        STEP_CHANGE: step_r <= STEP_UPDATE;
        default: begin
          step_r <= STEP_IDLE;
          o_done <= 1'b1;
        end
      endcase
    end
  end

  assign o_busy = step_r != STEP_IDLE || |divider_busy;

  // operands
  always_ff @(posedge i_clk) begin
    if (step_r == STEP_IDLE && i_start) begin
      track_r <= i_track;
      acc_r <= i_acc;
      slope_r <= i_slope;
      mu_r <= i_mu;
      live_r <= i_live;
    end
  end

  // normalization so the divisor fits the divider
  always_ff @(posedge i_clk) begin
    if (step_r == STEP_NORMALIZE) begin
      shift_r <= normalize_shift(acc_r.power);
      negative_r <= {acc_r.im < 0, acc_r.re < 0};
      magnitude_r[0] <= magnitude(acc_r.re);
      magnitude_r[1] <= magnitude(acc_r.im);
      o_filled <= acc_r.power >= FILL_MIN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_SHIFT) begin
      divisor_r <= DEN_W'(acc_r.power >>> shift_r);
      for (int c = 0; c < COMPONENTS; c++) begin
        scaled_r[c] <= ((WIDE_W'(magnitude_r[c]) << (track_r ? TRACK_SHIFT : FIT_SHIFT)) >> shift_r);
      end
    end
  end

  // dividers, one per component
  for (genvar c = 0; c < COMPONENTS; c++) begin : g_divider
    assign dividend[c] = scaled_r[c] > WIDE_W'(NUM_MAX) ? NUM_MAX : scaled_r[c][NUM_W-1:0];

    // verilator lint_off UNUSEDSIGNAL
    // the divisor is never zero because a filled node has at least FILL_MIN
    logic [DEN_W-1:0] remainder;
    logic by_zero;
    // verilator lint_on UNUSEDSIGNAL

    ozk_seq_div #(
        .NUM_W(NUM_W),
        .DEN_W(DEN_W)
    ) u_divider (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_start      (step_r == STEP_DIVIDE),
        .i_dividend   (dividend[c]),
        .i_divisor    (divisor_r),
        .o_busy       (divider_busy[c]),
        .o_done       (divider_done[c]),
        .o_quotient   (quotient[c]),
        .o_remainder  (remainder),
        .o_div_by_zero(by_zero)
    );
  end

  // round half away from zero and saturate symmetrically
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      if (step_r == STEP_ROUND) begin
        logic [NUM_W:0] rounded;
        logic [NUM_W:0] limit;
        rounded = ((NUM_W + 1)'(quotient[c]) + 1'b1) >> 1;
        limit   = track_r ? TRACK_LIMIT : FIT_LIMIT;
        clamped_r[c] <= rounded > limit ? RATIO_W'(limit) : RATIO_W'(rounded);
        ratio_saturated_r[c] <= rounded > limit;
      end
      if (step_r == STEP_SIGN) begin
        ratio_r[c] <= negative_r[c] ? -clamped_r[c] : clamped_r[c];
      end
    end
  end

  // tracking step
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      if (step_r == STEP_SLOPE) begin
        slope_product_r[c] <= ratio_r[c] * $signed({1'b0, slope_r});
      end
      if (step_r == STEP_SCALE) begin
        step_value_r[c] <= clamp_step(slope_product_r[c]);
      end
      if (step_r == STEP_MU) begin
        mu_product_r[c] <= step_value_r[c] * mu_r;
      end
      if (step_r == STEP_CHANGE) begin
        change_r[c] <= rounded_change(mu_product_r[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_NORMALIZE) begin
      o_value <= track_r ? live_r : '0;
      o_saturated <= 1'b0;
    end else if (step_r == STEP_FIT) begin
      o_value <= '{i: LUT_W'(ratio_r[0]), q: LUT_W'(ratio_r[1])};
      o_saturated <= |ratio_saturated_r;
    end else if (step_r == STEP_UPDATE) begin
      o_value <= '{
          i: saturate(updated(live_r.i, change_r[0])),
          q: saturate(updated(live_r.q, change_r[1]))
      };
      o_saturated <= saturates(
          updated(live_r.i, change_r[0])
      ) || saturates(
          updated(live_r.q, change_r[1])
      );
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_divisor_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_DIVIDE |-> divisor_r != '0);

  a_dividers_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divider_done[0] == divider_done[1]);

  a_fit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_FIT |-> ratio_r[0] > RATIO_W'(LUT_MIN) && ratio_r[0] <= RATIO_W'(LUT_MAX)
      && ratio_r[1] > RATIO_W'(LUT_MIN) && ratio_r[1] <= RATIO_W'(LUT_MAX));
`endif

endmodule
