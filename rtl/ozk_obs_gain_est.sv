module ozk_obs_gain_est
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ratio extremes on the aligned read
    input logic i_clear,
    input logic i_enable,
    input logic i_valid,
    input logic [1:0] i_use_sample,
    input adapt_pair_t i_obs_pair,
    input adapt_pair_t i_ref_pair,
    input mag_t i_threshold,

    // gain, inverse and normalized extremes from the sums of the read
    input logic i_solve,
    input logic signed [47:0] i_corr_i,
    input logic signed [47:0] i_corr_q,
    input logic signed [47:0] i_energy,

    output logic o_done,
    output logic o_zero,
    output logic signed [ALIGN_GAIN_W-1:0] o_gain_i,
    output logic signed [ALIGN_GAIN_W-1:0] o_gain_q,
    output logic o_extremes_valid,
    output loop_gain_t o_jmin,
    output loop_gain_t o_jmax
);

  localparam int LANES = 2;
  localparam int OPERAND_W = 16;
  localparam int LOW_BITS = ADAPT_W - OPERAND_W;
  localparam int MULT_W = 2 * OPERAND_W;
  localparam int CROSS_W = OPERAND_W + LOW_BITS + 1;
  localparam int REST_W = CROSS_W + 5;
  localparam int SQUARE_W = 2 * ADAPT_W;
  localparam int REF_POWER_W = MULT_W;
  localparam int LEAD_W = $clog2(SQUARE_W);
  localparam int EXP_DIFF_W = LEAD_W + 1;
  localparam int RECIP_W = 17;
  localparam int KEY_W = 31;
  localparam int SUM_W = 48;
  localparam int FIXED_W = 31;
  localparam int FIXED_FRAC = 12;
  localparam int OUTPUT_SCALE_LOG2 = 6;
  localparam int LANE_LATENCY = 11;

  // the sums come from 16-bit operands, y with 1.0 at 2^14 and yd at 2^15
  localparam int Y_FRAC = 14;
  localparam int YD_FRAC = 15;
  localparam logic signed [FP_EXP_W-1:0] CORR_SCALE = FP_EXP_W'(-(Y_FRAC + YD_FRAC));
  localparam logic signed [FP_EXP_W-1:0] ENERGY_SCALE = FP_EXP_W'(OUTPUT_SCALE_LOG2 - 2 * YD_FRAC);

  // |y|^2 and (64 |yd|)^2, so the square root of their ratio is |y| / |yd| / 64
  localparam logic signed [FP_EXP_W-1:0] SQUARE_SCALE = FP_EXP_W'(-2 * (Y_FRAC + LOW_BITS));
  localparam logic signed [FP_EXP_W-1:0] REF_SCALE = FP_EXP_W'(2 * OUTPUT_SCALE_LOG2 - 2 * YD_FRAC);

  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [REF_POWER_W-1:0] power_t;
  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    logic take;
    logic zero;
    logic signed [EXP_DIFF_W-1:0] exponent;
    logic [OPERAND_W-1:0] mant;
    square_t square;
    power_t power;
  } side_t;

  function automatic logic [LEAD_W-1:0] lead_one(input square_t value);
    logic [LEAD_W-1:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < SQUARE_W; bit_index++) begin
      if (value[bit_index]) begin
        index = LEAD_W'(bit_index);
      end
    end
    return index;
  endfunction

  power_t threshold_square_r;

  always_ff @(posedge i_clk) begin
    threshold_square_r <= i_threshold * i_threshold;
  end

  logic [LANES-1:0] seen_r;
  key_t [LANES-1:0] low_r;
  key_t [LANES-1:0] high_r;
  square_t [LANES-1:0] low_square_r;
  square_t [LANES-1:0] high_square_r;
  power_t [LANES-1:0] low_power_r;
  power_t [LANES-1:0] high_power_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // squares of y in three parts, y = 4 h + l, and of yd
    logic signed [OPERAND_W-1:0] y_high[2];
    logic [LOW_BITS-1:0] y_low[2];
    logic signed [OPERAND_W-1:0] yd[2];
    logic [1:0] valid_r;
    logic signed [MULT_W-1:0] high_part_r[2];
    logic signed [CROSS_W-1:0] cross_r[2];
    logic [2*LOW_BITS-1:0] low_bits_r[2];
    logic signed [MULT_W-1:0] ref_part_r[2];

    assign y_high[0] = OPERAND_W'(i_obs_pair[lane].i >>> LOW_BITS);
    assign y_high[1] = OPERAND_W'(i_obs_pair[lane].q >>> LOW_BITS);
    assign y_low[0]  = i_obs_pair[lane].i[LOW_BITS-1:0];
    assign y_low[1]  = i_obs_pair[lane].q[LOW_BITS-1:0];
    assign yd[0]     = OPERAND_W'(i_ref_pair[lane].i >>> 1);
    assign yd[1]     = OPERAND_W'(i_ref_pair[lane].q >>> 1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= '0;
      end else begin
        valid_r <= {valid_r[0], i_enable && i_valid && i_use_sample[lane]};
      end
    end

    always_ff @(posedge i_clk) begin
      for (int part = 0; part < 2; part++) begin
        high_part_r[part] <= y_high[part] * y_high[part];
        cross_r[part] <= y_high[part] * $signed({1'b0, y_low[part]});
        low_bits_r[part] <= y_low[part] * y_low[part];
        ref_part_r[part] <= yd[part] * yd[part];
      end
    end

    // sums of the parts, |y|^2 = 16 H + rest
    logic [2*LOW_BITS:0] low_sum;
    power_t high_sum_r;
    logic signed [REST_W-1:0] rest_r;
    power_t ref_sum_r;

    assign low_sum = (2 * LOW_BITS + 1)'(low_bits_r[0]) + (2 * LOW_BITS + 1)'(low_bits_r[1]);

    always_ff @(posedge i_clk) begin
      high_sum_r <= $unsigned(high_part_r[0]) + $unsigned(high_part_r[1]);
      rest_r <= ((REST_W'(cross_r[0]) + REST_W'(cross_r[1])) <<< 3) + REST_W'(low_sum);
      ref_sum_r <= $unsigned(ref_part_r[0]) + $unsigned(ref_part_r[1]);
    end

    // |y|^2 / 16 lies in [0, 2^31], so a 32-bit add is exact
    square_t square_r;
    power_t power_r;
    logic take_r;

    always_ff @(posedge i_clk) begin
      square_r <= {high_sum_r + REF_POWER_W'(rest_r >>> 4), rest_r[3:0]};
      power_r  <= ref_sum_r;
      take_r   <= valid_r[1] && ref_sum_r >= threshold_square_r && ref_sum_r != '0;
    end

    // leading ones, then 16-bit mantissas cut from the exact squares
    square_t square_d_r;
    power_t power_d_r;
    logic [LEAD_W-1:0] square_lead_r;
    logic [LEAD_W-1:0] power_lead_r;
    logic take_d_r;
    logic [OPERAND_W-1:0] power_mant_r;
    side_t side_r;
    // only the top bits of the normalized squares are kept
    /* verilator lint_off UNUSEDSIGNAL */
    square_t square_shifted;
    square_t power_shifted;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge i_clk) begin
      square_d_r <= square_r;
      power_d_r <= power_r;
      square_lead_r <= lead_one(square_r);
      power_lead_r <= lead_one(SQUARE_W'(power_r));
      take_d_r <= take_r;
    end

    assign square_shifted = square_d_r << (LEAD_W'(SQUARE_W - 1) - square_lead_r);
    assign power_shifted  = SQUARE_W'(power_d_r) << (LEAD_W'(SQUARE_W - 1) - power_lead_r);

    always_ff @(posedge i_clk) begin
      power_mant_r <= power_shifted[SQUARE_W-1-:OPERAND_W];
      side_r.mant <= square_shifted[SQUARE_W-1-:OPERAND_W];
      side_r.exponent <= EXP_DIFF_W'(square_lead_r) - EXP_DIFF_W'(power_lead_r);
      side_r.zero <= square_d_r == '0;
      side_r.take <= take_d_r;
      side_r.square <= square_d_r;
      side_r.power <= power_d_r;
    end

    // ratio of the squares through the table reciprocal, kept as a positive FP32 word
    logic [RECIP_W-1:0] recip;
    side_t recip_side;

    ozk_recip #(
        .SIDE_W($bits(side_t))
    ) u_recip (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_mant (power_mant_r),
        .i_side (side_r),
        .o_recip(recip),
        .o_side (recip_side)
    );

    // The reciprocal LSB is dropped to keep a 16x16 product, and the low
    // product bits lie below the FP32 fraction.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MULT_W-1:0] product_r;
    side_t product_side_r;
    /* verilator lint_on UNUSEDSIGNAL */
    key_t key_r;
    logic key_take_r;
    square_t key_square_r;
    power_t key_power_r;

    always_ff @(posedge i_clk) begin
      product_r <= recip_side.mant * OPERAND_W'(recip >> 1);
      product_side_r <= recip_side;
    end

    always_ff @(posedge i_clk) begin
      key_take_r   <= product_side_r.take;
      key_square_r <= product_side_r.square;
      key_power_r  <= product_side_r.power;
      if (product_side_r.zero) begin
        key_r <= '0;
      end else if (product_r[MULT_W-2]) begin
        key_r <= {
          FP_EXP_W'(FP_BIAS) + FP_EXP_W'(product_side_r.exponent), product_r[MULT_W-3-:FP_FRAC_W]
        };
      end else begin
        key_r <= {
          FP_EXP_W'(FP_BIAS - 1) + FP_EXP_W'(product_side_r.exponent),
          product_r[MULT_W-4-:FP_FRAC_W]
        };
      end
    end

    // a positive FP32 word orders like an integer, and the earlier sample wins a tie
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        seen_r[lane] <= 1'b0;
        low_r[lane] <= FP_MAX[KEY_W-1:0];
        high_r[lane] <= '0;
        low_square_r[lane] <= '0;
        low_power_r[lane] <= '0;
        high_square_r[lane] <= '0;
        high_power_r[lane] <= '0;
      end else if (key_take_r) begin
        seen_r[lane] <= 1'b1;
        if (key_r < low_r[lane]) begin
          low_r[lane] <= key_r;
          low_square_r[lane] <= key_square_r;
          low_power_r[lane] <= key_power_r;
        end
        if (key_r > high_r[lane]) begin
          high_r[lane] <= key_r;
          high_square_r[lane] <= key_square_r;
          high_power_r[lane] <= key_power_r;
        end
      end
    end

  end

  // FP32 program, one operation at a time
  typedef enum logic [2:0] {
    OP_FROM,
    OP_MUL,
    OP_ADD,
    OP_RSQRT,
    OP_TO,
    OP_CHECK,
    OP_END
  } op_e;

  typedef enum logic [4:0] {
    R_SRE,
    R_SIM,
    R_ENERGY,
    R_TEMP,
    R_POWER,
    R_RSQRT,
    R_SCALE,
    R_CRE,
    R_CIM,
    R_CMAG,
    R_LOW_NUM,
    R_LOW_DEN,
    R_HIGH_NUM,
    R_HIGH_DEN,
    R_LOW,
    R_HIGH,
    R_JMIN,
    R_JMAX
  } reg_e;

  typedef enum logic [1:0] {
    OUT_GAIN_I,
    OUT_GAIN_Q,
    OUT_JMIN,
    OUT_JMAX
  } out_e;

  typedef struct packed {
    op_e  op;
    reg_e a;
    reg_e b;
    reg_e dst;
    logic negate;
    out_e out;
  } step_t;

  localparam int STEPS = 30;
  localparam int PROGRAM_W = $clog2(STEPS);

  // c = 64 E conj(S) / |S|^2 until the output, and J = (|y| / (64 |yd|)) (64 |c|)
  function automatic step_t program_step(input logic [PROGRAM_W-1:0] index);
    step_t entry;
    entry = '{op: OP_END, a: R_SRE, b: R_SRE, dst: R_SRE, negate: 1'b0, out: OUT_GAIN_I};
    case (index)
      PROGRAM_W'(0): entry = '{OP_FROM, R_SRE, R_SRE, R_SRE, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(1): entry = '{OP_FROM, R_SIM, R_SIM, R_SIM, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(2): entry = '{OP_FROM, R_ENERGY, R_ENERGY, R_ENERGY, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(3): entry = '{OP_MUL, R_SRE, R_SRE, R_TEMP, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(4): entry = '{OP_MUL, R_SIM, R_SIM, R_POWER, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(5): entry = '{OP_ADD, R_TEMP, R_POWER, R_POWER, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(6): entry = '{OP_CHECK, R_POWER, R_POWER, R_POWER, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(7): entry = '{OP_RSQRT, R_POWER, R_POWER, R_RSQRT, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(8): entry = '{OP_MUL, R_RSQRT, R_RSQRT, R_TEMP, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(9): entry = '{OP_MUL, R_ENERGY, R_TEMP, R_SCALE, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(10): entry = '{OP_MUL, R_SRE, R_SCALE, R_CRE, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(11): entry = '{OP_MUL, R_SIM, R_SCALE, R_CIM, 1'b1, OUT_GAIN_I};
      PROGRAM_W'(12): entry = '{OP_MUL, R_ENERGY, R_RSQRT, R_CMAG, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(13): entry = '{OP_FROM, R_LOW_NUM, R_LOW_NUM, R_LOW_NUM, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(14): entry = '{OP_FROM, R_LOW_DEN, R_LOW_DEN, R_LOW_DEN, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(15): entry = '{OP_MUL, R_LOW_NUM, R_LOW_DEN, R_TEMP, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(16): entry = '{OP_RSQRT, R_TEMP, R_TEMP, R_TEMP, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(17): entry = '{OP_MUL, R_LOW_NUM, R_TEMP, R_LOW, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(18): entry = '{OP_FROM, R_HIGH_NUM, R_HIGH_NUM, R_HIGH_NUM, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(19): entry = '{OP_FROM, R_HIGH_DEN, R_HIGH_DEN, R_HIGH_DEN, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(20): entry = '{OP_MUL, R_HIGH_NUM, R_HIGH_DEN, R_TEMP, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(21): entry = '{OP_RSQRT, R_TEMP, R_TEMP, R_TEMP, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(22): entry = '{OP_MUL, R_HIGH_NUM, R_TEMP, R_HIGH, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(23): entry = '{OP_MUL, R_LOW, R_CMAG, R_JMIN, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(24): entry = '{OP_MUL, R_HIGH, R_CMAG, R_JMAX, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(25): entry = '{OP_TO, R_CRE, R_CRE, R_CRE, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(26): entry = '{OP_TO, R_CIM, R_CIM, R_CIM, 1'b0, OUT_GAIN_Q};
      PROGRAM_W'(27): entry = '{OP_TO, R_JMIN, R_JMIN, R_JMIN, 1'b0, OUT_JMIN};
      PROGRAM_W'(28): entry = '{OP_TO, R_JMAX, R_JMAX, R_JMAX, 1'b0, OUT_JMAX};
      default: ;
    endcase
    return entry;
  endfunction

  logic running_r;
  logic issue_r;
  logic [PROGRAM_W-1:0] step_r;
  step_t step;
  fp32_t regs_r[R_JMAX+1];
  fp32_t operand_a;
  fp32_t operand_b;
  fp32_t rsqrt_operand;
  logic result_valid;
  fp32_t result;
  logic signed [SUM_W-1:0] from_data;
  logic signed [FP_EXP_W-1:0] from_scale;
  logic from_valid;
  fp32_t from_result;
  logic mul_valid;
  fp32_t mul_result;
  logic add_valid;
  fp32_t add_result;
  // ready is only checked by an assertion, and saturation is redone per output
  /* verilator lint_off UNUSEDSIGNAL */
  logic rsqrt_ready;
  logic fixed_saturated;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rsqrt_valid;
  fp32_t rsqrt_result;
  logic fixed_valid;
  logic signed [FIXED_W-1:0] fixed_result;

  // extremes of both lanes, merged on the solve clock with lane 0 winning a tie
  square_t low_square_sel_r;
  power_t low_power_sel_r;
  square_t high_square_sel_r;
  power_t high_power_sel_r;

  always_ff @(posedge i_clk) begin
    if (i_solve) begin
      if (low_r[1] < low_r[0]) begin
        low_square_sel_r <= low_square_r[1];
        low_power_sel_r  <= low_power_r[1];
      end else begin
        low_square_sel_r <= low_square_r[0];
        low_power_sel_r  <= low_power_r[0];
      end
      if (high_r[1] > high_r[0]) begin
        high_square_sel_r <= high_square_r[1];
        high_power_sel_r  <= high_power_r[1];
      end else begin
        high_square_sel_r <= high_square_r[0];
        high_power_sel_r  <= high_power_r[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_extremes_valid <= 1'b0;
    else if (i_solve) o_extremes_valid <= seen_r != '0;
  end

  assign step = program_step(step_r);
  assign operand_a = regs_r[step.a];
  assign operand_b = step.negate ? fp_negate(regs_r[step.b]) : regs_r[step.b];

  // A zero operand goes to the square root as 1.0, which keeps the program
  // length fixed. It occurs only for a ratio with a zero |y|^2, so the ratio stays zero.
  assign rsqrt_operand = fp_is_zero(operand_a) ? FP_ONE : operand_a;

  always_comb begin
    from_data  = i_corr_i;
    from_scale = CORR_SCALE;
    case (step.a)
      R_SIM:   from_data = i_corr_q;
      R_ENERGY: begin
        from_data  = i_energy;
        from_scale = ENERGY_SCALE;
      end
      R_LOW_NUM: begin
        from_data  = SUM_W'(low_square_sel_r);
        from_scale = SQUARE_SCALE;
      end
      R_LOW_DEN: begin
        from_data  = SUM_W'(low_power_sel_r);
        from_scale = REF_SCALE;
      end
      R_HIGH_NUM: begin
        from_data  = SUM_W'(high_square_sel_r);
        from_scale = SQUARE_SCALE;
      end
      R_HIGH_DEN: begin
        from_data  = SUM_W'(high_power_sel_r);
        from_scale = REF_SCALE;
      end
      default: ;
    endcase
  end

  always_comb begin
    result_valid = 1'b0;
    result = mul_result;
    case (step.op)
      OP_FROM: begin
        result_valid = from_valid;
        result = from_result;
      end
      OP_MUL: begin
        result_valid = mul_valid;
      end
      OP_ADD: begin
        result_valid = add_valid;
        result = add_result;
      end
      OP_RSQRT: begin
        result_valid = rsqrt_valid;
        result = rsqrt_result;
      end
      OP_TO: begin
        result_valid = fixed_valid;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      issue_r <= 1'b0;
      o_done <= 1'b0;
    end else begin
      o_done  <= 1'b0;
      issue_r <= 1'b0;
      if (i_solve) begin
        running_r <= 1'b1;
        issue_r <= 1'b1;
        step_r <= '0;
        o_zero <= 1'b0;
      end else if (running_r) begin
        if (step.op == OP_END) begin
          running_r <= 1'b0;
          o_done <= 1'b1;
        end else if (step.op == OP_CHECK) begin
          if (fp_is_zero(operand_a)) begin
            running_r <= 1'b0;
            o_done <= 1'b1;
            o_zero <= 1'b1;
          end else begin
            step_r  <= step_r + PROGRAM_W'(1);
            issue_r <= 1'b1;
          end
        end else if (result_valid) begin
          step_r  <= step_r + PROGRAM_W'(1);
          issue_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (running_r && result_valid && step.op != OP_TO) begin
      regs_r[step.dst] <= result;
    end
  end

  // fixed-point results, c clamped to Q6.18 and J to unsigned Q4.12
  always_ff @(posedge i_clk) begin
    if (running_r && step.op == OP_TO && fixed_valid) begin
      case (step.out)
        OUT_GAIN_I: o_gain_i <= clamp_gain(fixed_result);
        OUT_GAIN_Q: o_gain_q <= clamp_gain(fixed_result);
        OUT_JMIN: o_jmin <= clamp_loop_gain(fixed_result);
        default: o_jmax <= clamp_loop_gain(fixed_result);
      endcase
    end
  end

  function automatic logic signed [ALIGN_GAIN_W-1:0] clamp_gain(
      input logic signed [FIXED_W-1:0] value);
    if (value > FIXED_W'((1 << (ALIGN_GAIN_W - 1)) - 1)) begin
      return ALIGN_GAIN_W'((1 << (ALIGN_GAIN_W - 1)) - 1);
    end else if (value < -FIXED_W'(1 << (ALIGN_GAIN_W - 1))) begin
      return ALIGN_GAIN_W'(-(1 << (ALIGN_GAIN_W - 1)));
    end
    return ALIGN_GAIN_W'(value);
  endfunction

  function automatic loop_gain_t clamp_loop_gain(input logic signed [FIXED_W-1:0] value);
    if (value < 0) begin
      return '0;
    end else if (value > FIXED_W'((1 << LOOP_GAIN_W) - 1)) begin
      return '1;
    end
    return LOOP_GAIN_W'(value);
  endfunction

  // FP32 units
  ozk_fp_from_fixed #(
      .WIDTH(SUM_W),
      .FRAC (0)
  ) u_from_fixed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue_r && step.op == OP_FROM),
      .i_data (from_data),
      .i_scale(from_scale),
      .o_valid(from_valid),
      .o_data (from_result)
  );

  ozk_fp_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (issue_r && step.op == OP_MUL),
      .i_a      (operand_a),
      .i_b      (operand_b),
      .o_valid  (mul_valid),
      .o_product(mul_result)
  );

  ozk_fp_add u_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue_r && step.op == OP_ADD),
      .i_a    (operand_a),
      .i_b    (operand_b),
      .o_valid(add_valid),
      .o_sum  (add_result)
  );

  ozk_fp_rsqrt u_rsqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue_r && step.op == OP_RSQRT),
      .i_data (rsqrt_operand),
      .o_ready(rsqrt_ready),
      .o_valid(rsqrt_valid),
      .o_data (rsqrt_result)
  );

  ozk_fp_to_fixed #(
      .WIDTH(FIXED_W),
      .FRAC (FIXED_FRAC)
  ) u_to_fixed (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (issue_r && step.op == OP_TO),
      .i_data     (operand_a),
      .o_valid    (fixed_valid),
      .o_data     (fixed_result),
      .o_saturated(fixed_saturated)
  );

`ifndef SYNTHESIS
  a_solve_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_solve |-> !running_r);

  a_rsqrt_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_r && step.op == OP_RSQRT |-> rsqrt_ready);

  // the extremes must be final when the solve takes them
  logic sample_entry;
  logic [LANE_LATENCY-1:0] in_flight_r;

  assign sample_entry = i_enable && i_valid && i_use_sample != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_flight_r <= '0;
    else in_flight_r <= {in_flight_r[LANE_LATENCY-2:0], sample_entry};
  end

  a_lanes_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_solve |-> !sample_entry && in_flight_r == '0);
`endif

endmodule
