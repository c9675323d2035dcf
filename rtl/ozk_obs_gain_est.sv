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
  localparam int LEAD_W = $clog2(MAG_W);
  localparam int EXP_DIFF_W = LEAD_W + 2;
  localparam int RECIP_W = 17;
  localparam int MULT_W = 2 * MAG_W;
  localparam int RATIO_W = 31;
  localparam int SUM_W = 48;
  localparam int FIXED_W = 31;
  localparam int FIXED_FRAC = 12;
  localparam int OUTPUT_SCALE_LOG2 = 6;

  // y and yd are taken as 16-bit operands, y with 1.0 at 2^14 and yd at 2^15
  localparam int Y_FRAC = 14;
  localparam int YD_FRAC = 15;
  localparam logic signed [FP_EXP_W-1:0] CORR_SCALE = FP_EXP_W'(-(Y_FRAC + YD_FRAC));
  localparam logic signed [FP_EXP_W-1:0] ENERGY_SCALE = FP_EXP_W'(OUTPUT_SCALE_LOG2 - 2 * YD_FRAC);

  // ratio |y| / |yd| / 64 is formed directly as a positive FP32 word
  localparam int RATIO_BIAS = FP_BIAS + YD_FRAC - Y_FRAC - OUTPUT_SCALE_LOG2 - 1;

  typedef struct packed {
    logic take;
    logic y_zero;
    logic signed [EXP_DIFF_W-1:0] exponent;
    mag_t y_mant;
  } side_t;

  function automatic logic [LEAD_W-1:0] lead_one(input mag_t value);
    logic [LEAD_W-1:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (value[bit_index]) begin
        index = LEAD_W'(bit_index);
      end
    end
    return index;
  endfunction

  logic [LANES-1:0][RATIO_W-1:0] low_r;
  logic [LANES-1:0][RATIO_W-1:0] high_r;
  logic [LANES-1:0] seen_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // magnitudes
    iq_t y;
    iq_t yd;
    mag_t y_mag;
    mag_t yd_mag;
    logic [CORDIC_LATENCY-1:0] valid_r;

    assign y.i  = SAMPLE_W'(i_obs_pair[lane].i >>> 2);
    assign y.q  = SAMPLE_W'(i_obs_pair[lane].q >>> 2);
    assign yd.i = SAMPLE_W'(i_ref_pair[lane].i >>> 1);
    assign yd.q = SAMPLE_W'(i_ref_pair[lane].q >>> 1);

    ozk_cordic_mag u_y_mag (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_sample(y),
        .o_mag   (y_mag)
    );

    ozk_cordic_mag u_yd_mag (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_sample(yd),
        .o_mag   (yd_mag)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= '0;
      end else begin
        valid_r <= {valid_r[CORDIC_LATENCY-2:0], i_enable && i_valid && i_use_sample[lane]};
      end
    end

    // leading ones, then normalized mantissas
    mag_t y_mag_r;
    mag_t yd_mag_r;
    logic [LEAD_W-1:0] y_lead_r;
    logic [LEAD_W-1:0] yd_lead_r;
    logic take_r;
    mag_t yd_mant_r;
    side_t side_r;

    always_ff @(posedge i_clk) begin
      y_mag_r <= y_mag;
      yd_mag_r <= yd_mag;
      y_lead_r <= lead_one(y_mag);
      yd_lead_r <= lead_one(yd_mag);
      take_r <= valid_r[CORDIC_LATENCY-1] && yd_mag >= i_threshold && yd_mag != '0;
    end

    always_ff @(posedge i_clk) begin
      yd_mant_r <= yd_mag_r << (LEAD_W'(MAG_W - 1) - yd_lead_r);
      side_r.y_mant <= y_mag_r << (LEAD_W'(MAG_W - 1) - y_lead_r);
      side_r.exponent <= EXP_DIFF_W'(y_lead_r) - EXP_DIFF_W'(yd_lead_r);
      side_r.y_zero <= y_mag_r == '0;
      side_r.take <= take_r;
    end

    // y / yd through the table reciprocal
    logic [RECIP_W-1:0] recip;
    side_t recip_side;

    ozk_recip #(
        .SIDE_W($bits(side_t))
    ) u_recip (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_mant (yd_mant_r),
        .i_side (side_r),
        .o_recip(recip),
        .o_side (recip_side)
    );

    // The reciprocal LSB is dropped to keep a 16x16 product, and the low
    // product bits lie below the FP32 fraction.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MULT_W-1:0] product_r;
    /* verilator lint_on UNUSEDSIGNAL */
    logic product_zero_r;
    logic product_take_r;
    logic signed [EXP_DIFF_W-1:0] product_exponent_r;
    logic [RATIO_W-1:0] ratio_r;
    logic ratio_take_r;

    always_ff @(posedge i_clk) begin
      product_r <= recip_side.y_mant * MAG_W'(recip >> 1);
      product_zero_r <= recip_side.y_zero;
      product_take_r <= recip_side.take;
      product_exponent_r <= recip_side.exponent;
    end

    always_ff @(posedge i_clk) begin
      ratio_take_r <= product_take_r;
      if (product_zero_r) begin
        ratio_r <= '0;
      end else if (product_r[MULT_W-2]) begin
        ratio_r <= {
          FP_EXP_W'(RATIO_BIAS + 1) + FP_EXP_W'(product_exponent_r), product_r[MULT_W-3-:FP_FRAC_W]
        };
      end else begin
        ratio_r <= {
          FP_EXP_W'(RATIO_BIAS) + FP_EXP_W'(product_exponent_r), product_r[MULT_W-4-:FP_FRAC_W]
        };
      end
    end

    // a positive FP32 word orders like an integer
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        seen_r[lane] <= 1'b0;
        low_r[lane]  <= FP_MAX[RATIO_W-1:0];
        high_r[lane] <= '0;
      end else if (ratio_take_r) begin
        seen_r[lane] <= 1'b1;
        if (ratio_r < low_r[lane]) begin
          low_r[lane] <= ratio_r;
        end
        if (ratio_r > high_r[lane]) begin
          high_r[lane] <= ratio_r;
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

  typedef enum logic [3:0] {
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

  localparam int STEPS = 20;
  localparam int PROGRAM_W = $clog2(STEPS);

  // c = E conj(S) / |S|^2 and J = (|y| / |yd|) |c|, both scaled by 64 until the output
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
      PROGRAM_W'(13): entry = '{OP_MUL, R_LOW, R_CMAG, R_JMIN, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(14): entry = '{OP_MUL, R_HIGH, R_CMAG, R_JMAX, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(15): entry = '{OP_TO, R_CRE, R_CRE, R_CRE, 1'b0, OUT_GAIN_I};
      PROGRAM_W'(16): entry = '{OP_TO, R_CIM, R_CIM, R_CIM, 1'b0, OUT_GAIN_Q};
      PROGRAM_W'(17): entry = '{OP_TO, R_JMIN, R_JMIN, R_JMIN, 1'b0, OUT_JMIN};
      PROGRAM_W'(18): entry = '{OP_TO, R_JMAX, R_JMAX, R_JMAX, 1'b0, OUT_JMAX};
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

  assign step = program_step(step_r);
  assign operand_a = regs_r[step.a];
  assign operand_b = step.negate ? fp_negate(regs_r[step.b]) : regs_r[step.b];

  always_comb begin
    from_data  = i_corr_i;
    from_scale = CORR_SCALE;
    if (step.a == R_SIM) begin
      from_data = i_corr_q;
    end else if (step.a == R_ENERGY) begin
      from_data  = i_energy;
      from_scale = ENERGY_SCALE;
    end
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

  // register file, lane extremes merged on the solve clock
  always_ff @(posedge i_clk) begin
    if (i_solve) begin
      regs_r[R_LOW] <= {1'b0, low_r[0] < low_r[1] ? low_r[0] : low_r[1]};
      regs_r[R_HIGH] <= {1'b0, high_r[0] > high_r[1] ? high_r[0] : high_r[1]};
      o_extremes_valid <= seen_r != '0;
    end else if (running_r && result_valid && step.op != OP_TO) begin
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
      .i_data (operand_a),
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
`endif

endmodule
