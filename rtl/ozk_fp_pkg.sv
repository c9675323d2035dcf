package ozk_fp_pkg;

  import ozk_pkg::fp32_t;

  localparam int FP_EXP_W = 8;
  localparam int FP_FRAC_W = 23;
  localparam int FP_MAN_W = FP_FRAC_W + 1;
  localparam int FP_BIAS = 127;
  localparam int FP_EXP_TOP = 255;

  localparam fp32_t FP_ZERO = 32'h0000_0000;
  localparam fp32_t FP_ONE = 32'h3F80_0000;
  localparam fp32_t FP_THREE_HALVES = 32'h3FC0_0000;
  localparam fp32_t FP_MAX = 32'h7F7F_FFFF;
  localparam fp32_t FP_EXP_MASK = 32'h7F80_0000;

  // pipeline depths in clocks
  localparam int FP_ADD_LATENCY = 6;
  localparam int FP_MUL_LATENCY = 6;
  localparam int FP_FROM_FIXED_LATENCY = 5;
  localparam int FP_TO_FIXED_LATENCY = 4;
  localparam int FP_CMAC_LATENCY = FP_MUL_LATENCY + 2 * FP_ADD_LATENCY;
  localparam int FP_CMAC_ACC_GAP = FP_ADD_LATENCY + 2;
  localparam int FP_RSQRT_STEPS = 2;
  localparam int FP_RSQRT_STEP_CLOCKS = 3 * FP_MUL_LATENCY + FP_ADD_LATENCY;
  localparam int FP_RSQRT_LATENCY = 2 + FP_RSQRT_STEPS * FP_RSQRT_STEP_CLOCKS;

  // signed exponent of an intermediate result, wide enough for every unit
  localparam int FP_WIDE_EXP_W = 11;
  typedef logic signed [FP_WIDE_EXP_W-1:0] wide_exp_t;

  // subnormals count as zero
  function automatic logic fp_is_zero(fp32_t value);
    return (value & FP_EXP_MASK) == '0;
  endfunction

  function automatic fp32_t fp_negate(fp32_t value);
    return {~value[31], value[30:0]};
  endfunction

  // normal result from sign, unbiased-plus-bias exponent and fraction, with
  // flush to zero below the normal range and saturation above it
  function automatic fp32_t fp_pack(logic sign, wide_exp_t exponent,
                                    logic [FP_FRAC_W-1:0] fraction);
    if (exponent <= 0) begin
      return {sign, 31'd0};
    end else if (exponent >= wide_exp_t'(FP_EXP_TOP)) begin
      return {sign, FP_MAX[30:0]};
    end
    return {sign, exponent[FP_EXP_W-1:0], fraction};
  endfunction

  // multiply by 2^shift
  function automatic fp32_t fp_ldexp(fp32_t value, logic signed [FP_EXP_W:0] shift);
    wide_exp_t exponent;
    if (fp_is_zero(value)) begin
      return {value[31], 31'd0};
    end
    exponent = wide_exp_t'({1'b0, value[30:23]}) + wide_exp_t'(shift);
    return fp_pack(value[31], exponent, value[22:0]);
  endfunction

endpackage
