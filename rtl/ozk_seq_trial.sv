module ozk_seq_trial
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_start,
    input  logic   i_stop,
    input  logic   i_pooled,
    output logic   o_busy,
    output logic   o_done,
    output logic   o_commit,
    output logic   o_fail,
    output err_e   o_err,
    output phase_e o_phase,
    output logic   o_verified,
    output logic   o_low_drive,

    // job parameters and the chain's own state
    input logic [CHAIN_W-1:0] i_chain,
    input logic [2:0] i_log2_l,
    input logic [3:0] i_log2_n,
    input logic i_tap_valid,
    input pair_t i_tap_pair,
    input logic [15:0] i_peak_floor,
    input sel_e i_live,
    input logic i_shadow,
    input logic i_live_restored,

    // shadow bank and trial state of the job's chain
    input logic i_shadow_open,
    input logic i_writing,
    input logic i_running,
    output bank_op_e o_bank_op,
    input logic i_bank_op_done,
    input logic i_bank_op_ok,

    output logic o_cap_start,
    output logic o_single,
    input  logic i_cap_busy,
    input  logic i_cap_done,
    input  logic i_cap_fail,
    input  err_e i_cap_err,

    output logic  o_pass_start,
    input  logic  i_pass_busy,
    input  logic  i_pass_done,
    input  logic  i_pass_fail,
    input  err_e  i_pass_err,
    input  fp32_t i_err_norm,
    input  fp32_t i_ref_norm,

    // baseline norms, and the norms of a set for the NMSE registers
    input  fp32_t i_live_err,
    input  fp32_t i_live_ref,
    output logic  o_report,
    output logic  o_report_candidate,
    output fp32_t o_report_err,
    output fp32_t o_report_ref,

    output logic  o_decide_start,
    output fp32_t o_decide_a,
    output fp32_t o_decide_b,
    output fp32_t o_decide_c,
    output fp32_t o_decide_d,
    input  logic  i_decide_done,
    input  logic  i_decide_pass,

    // kept for the decision, read by the registers
    output fp32_t [CHAINS-1:0] o_noise_energy,
    output peak_power_t [CHAINS-1:0][1:0] o_bank_peak
);

  localparam int SEG_W = TRIAL_SEG_W;
  localparam int LIVE = 0;
  localparam int CAND = 1;

  // FP32 units: two adders for the pools and the noise correction, one
  // multiplier for the noise energy and its uncertainty
  logic add_valid;
  fp32_t add_a[2];
  fp32_t add_b[2];
  logic [1:0] sum_valid;
  logic sum_ready;
  fp32_t sum[2];
  logic mul_valid;
  fp32_t mul_a;
  fp32_t mul_b;
  logic product_valid;
  fp32_t product;

  fp32_t seg_err_r, seg_ref_r;
  fp32_t pool_err_r[2];
  fp32_t pool_ref_r[2];
  fp32_t corr_cand_r, corr_live_r;
  fp32_t noise_r[CHAINS];
  fp32_t noise_bias_r;
  fp32_t noise_count_r;
  logic pool_cand_r;

  trial_state_e state_r;
  logic stop_nxt;
  logic pooled_r;
  logic peak_ok_r;
  logic [SEG_W-1:0] seg_r;
  logic cand_on_r;
  logic want_cand;

  ozk_seq_trial_ctrl u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_stop         (i_stop),
      .i_pooled       (i_pooled),
      .o_busy         (o_busy),
      .o_done         (o_done),
      .o_commit       (o_commit),
      .o_fail         (o_fail),
      .o_err          (o_err),
      .o_phase        (o_phase),
      .o_verified     (o_verified),
      .o_low_drive    (o_low_drive),
      .i_log2_l       (i_log2_l),
      .i_shadow_open  (i_shadow_open),
      .i_writing      (i_writing),
      .i_running      (i_running),
      .i_live_restored(i_live_restored),
      .o_bank_op      (o_bank_op),
      .i_bank_op_done (i_bank_op_done),
      .i_bank_op_ok   (i_bank_op_ok),
      .o_cap_start    (o_cap_start),
      .o_single       (o_single),
      .i_cap_busy     (i_cap_busy),
      .i_cap_done     (i_cap_done),
      .i_cap_fail     (i_cap_fail),
      .i_cap_err      (i_cap_err),
      .o_pass_start   (o_pass_start),
      .i_pass_busy    (i_pass_busy),
      .i_pass_done    (i_pass_done),
      .i_pass_fail    (i_pass_fail),
      .i_pass_err     (i_pass_err),
      .o_decide_start (o_decide_start),
      .i_decide_done  (i_decide_done),
      .i_decide_pass  (i_decide_pass),
      .o_state        (state_r),
      .o_stopping     (stop_nxt),
      .o_pooled       (pooled_r),
      .o_seg          (seg_r),
      .o_cand_on      (cand_on_r),
      .o_want_cand    (want_cand),
      .o_add_valid    (add_valid),
      .i_sum_ready    (sum_ready),
      .i_product_valid(product_valid),
      .i_peak_ok      (peak_ok_r)
  );



  // scoring arithmetic
  localparam int POOL_SHIFT = 2;

  // L / (L - 1) for log2 L of 1 to 6
  function automatic fp32_t noise_scale(logic [2:0] log2_l);
    case (log2_l)
      3'd1: return 32'h4000_0000;
      3'd2: return 32'h3FAA_AAAB;
      3'd3: return 32'h3F92_4925;
      3'd4: return 32'h3F88_8889;
      3'd5: return 32'h3F84_2108;
      default: return 32'h3F82_0821;
    endcase
  endfunction

  // 3 sqrt(8N) - 4N for log2 N of 10 to 13
  function automatic fp32_t noise_bias(logic [3:0] log2_n);
    case (log2_n)
      4'd10:   return 32'hC56F_0789;
      4'd11:   return 32'hC5F4_0000;
      4'd12:   return 32'hC677_83C5;
      default: return 32'hC6FA_0000;
    endcase
  endfunction

  function automatic fp32_t fp_negate(fp32_t value);
    return {~value[31], value[30:0]};
  endfunction

  // exponent shifts of a value known to stay in the normal range
  function automatic fp32_t fp_scale_up(fp32_t value, logic [FP_EXP_W-1:0] shift);
    if (fp_is_zero(value)) return FP_ZERO;
    return {value[31], value[30:23] + shift, value[22:0]};
  endfunction

  function automatic fp32_t fp_scale_down(fp32_t value, logic [FP_EXP_W-1:0] shift);
    return {value[31], value[30:23] - shift, value[22:0]};
  endfunction

  fp32_t chain_noise;
  logic [FP_EXP_W-1:0] log2_n_exp;

  always_comb begin
    chain_noise = noise_r[0];
    for (int c = 0; c < CHAINS; c++) begin
      if (i_chain == CHAIN_W'(c)) chain_noise = noise_r[c];
    end
  end

  assign log2_n_exp = FP_EXP_W'(i_log2_n);

  always_comb begin
    add_a[0] = pool_err_r[want_cand];
    add_b[0] = seg_err_r;
    add_a[1] = pool_ref_r[want_cand];
    add_b[1] = seg_ref_r;
    if (state_r == TR_NOISE) begin
      add_a[0] = seg_err_r;
      add_b[0] = fp_negate(pool_err_r[CAND]);
    end
    if (state_r == TR_CORRECT) begin
      add_a[0] = pool_err_r[CAND];
      add_b[0] = noise_bias_r;
      add_a[1] = pool_err_r[LIVE];
      add_b[1] = fp_negate(noise_count_r);
    end
  end

  assign sum_ready = &sum_valid;

  for (genvar a = 0; a < 2; a++) begin : g_add
    ozk_fp_add u_add (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(add_valid),
        .i_a    (add_a[a]),
        .i_b    (add_b[a]),
        .o_valid(sum_valid[a]),
        .o_sum  (sum[a])
    );
  end

  // the noise of the chain times the bias constant at a TRACK start, the
  // difference of the two noise captures times L / ((L - 1) N) otherwise
  always_comb begin
    mul_valid = (state_r == TR_IDLE && i_start && i_pooled) ||
        (state_r == TR_NOISE_ADD && sum_ready);
    mul_a = chain_noise;
    mul_b = noise_bias(i_log2_n);
    if (state_r != TR_IDLE) begin
      mul_a = sum[0];
      mul_b = fp_scale_down(noise_scale(i_log2_l), log2_n_exp);
    end
  end

  ozk_fp_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mul_valid),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_valid  (product_valid),
      .o_product(product)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CHAINS; c++) noise_r[c] <= FP_ZERO;
    end else if (state_r == TR_NOISE_MUL && product_valid) begin
      for (int c = 0; c < CHAINS; c++) begin
        if (i_chain == CHAIN_W'(c)) noise_r[c] <= product[31] ? FP_ZERO : product;
      end
    end
  end

  for (genvar c = 0; c < CHAINS; c++) begin : g_noise
    assign o_noise_energy[c] = noise_r[c];
  end

  always_ff @(posedge i_clk) begin
    if (state_r == TR_IDLE && i_start) begin
      for (int set = 0; set < 2; set++) begin
        pool_err_r[set] <= FP_ZERO;
        pool_ref_r[set] <= FP_ZERO;
      end
      noise_count_r <= fp_scale_up(chain_noise, log2_n_exp + FP_EXP_W'(POOL_SHIFT));
    end
    if (state_r == TR_NMSE_RUN && i_pass_done) begin
      seg_err_r <= i_err_norm;
      seg_ref_r <= i_ref_norm;
      if (!pooled_r && seg_r == '0) begin
        pool_err_r[CAND] <= i_err_norm;
        pool_ref_r[CAND] <= i_ref_norm;
      end
    end
    if (state_r == TR_POOL) pool_cand_r <= want_cand;
    if (state_r == TR_POOL_RUN && sum_ready) begin
      pool_err_r[pool_cand_r] <= sum[0];
      pool_ref_r[pool_cand_r] <= sum[1];
    end
    if (state_r != TR_NOISE_MUL && product_valid) noise_bias_r <= product;
    if (state_r == TR_CORRECT_RUN && sum_ready) begin
      corr_cand_r <= sum[0];
      corr_live_r <= sum[1][31] ? FP_ZERO : sum[1];
    end
  end

  // norms for the NMSE registers
  always_comb begin
    o_report = 1'b0;
    o_report_candidate = 1'b1;
    o_report_err = pool_err_r[CAND];
    o_report_ref = pool_ref_r[CAND];
    if (state_r == TR_NMSE_RUN && i_pass_done && !pooled_r && seg_r == '0 && !stop_nxt) begin
      o_report = 1'b1;
      o_report_err = i_err_norm;
      o_report_ref = i_ref_norm;
    end
    if (state_r == TR_REPORT_LIVE || state_r == TR_REPORT_CAND) begin
      o_report = !stop_nxt;
      o_report_candidate = state_r == TR_REPORT_CAND;
      o_report_err = pool_err_r[state_r==TR_REPORT_CAND];
      o_report_ref = pool_ref_r[state_r==TR_REPORT_CAND];
    end
  end

  // decision operands, commit when a * b * M <= c * d
  assign o_decide_a = pooled_r ? corr_cand_r : pool_err_r[CAND];
  assign o_decide_b = pooled_r ? pool_ref_r[LIVE] : i_live_ref;
  assign o_decide_c = pooled_r ? corr_live_r : i_live_err;
  assign o_decide_d = pool_ref_r[CAND];

  // verified peak, the largest |x|^2 at the chain input while a capture of the
  // candidate runs
  localparam int PEAK_W = 2 * SAMPLE_W;
  localparam int HALF_W = PEAK_W / 2;
  localparam int LANES = 2;
  typedef logic [PEAK_W-1:0] peak_t;

  logic window_r;
  pair_t pair_r;
  logic square_valid_r;
  peak_t [LANES-1:0] square_i_r;
  peak_t [LANES-1:0] square_q_r;
  logic power_valid_r;
  peak_t [LANES-1:0] power_r;
  logic pair_valid_r;
  peak_t pair_peak_r;
  peak_t peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= 1'b0;
      square_valid_r <= 1'b0;
      power_valid_r <= 1'b0;
      pair_valid_r <= 1'b0;
      peak_r <= '0;
    end else begin
      window_r <= state_r == TR_CAP_RUN && cand_on_r && i_tap_valid;
      square_valid_r <= window_r;
      power_valid_r <= square_valid_r;
      pair_valid_r <= power_valid_r;
      if (state_r == TR_IDLE && i_start) begin
        peak_r <= '0;
      end else if (pair_valid_r && pair_peak_r > peak_r) begin
        peak_r <= pair_peak_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r <= i_tap_pair;
    for (int lane = 0; lane < LANES; lane++) begin
      square_i_r[lane] <= peak_t'(pair_r[lane].i * pair_r[lane].i);
      square_q_r[lane] <= peak_t'(pair_r[lane].q * pair_r[lane].q);
      power_r[lane] <= square_i_r[lane] + square_q_r[lane];
    end
    pair_peak_r <= power_r[1] > power_r[0] ? power_r[1] : power_r[0];
  end

  // peak of the set that made each bank committed
  peak_t [CHAINS-1:0][1:0] bank_peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_peak_r <= '0;
    end else if (o_bank_op == BANK_OP_COMMIT) begin
      for (int c = 0; c < CHAINS; c++) begin
        if (i_chain == CHAIN_W'(c)) bank_peak_r[c][i_shadow] <= peak_r;
      end
    end
  end

  assign o_bank_peak = bank_peak_r;

  // The floor follows the live bank all the time. Both stay fixed from the job
  // start until the decision, which comes an NMSE pass after the capture.
  peak_t live_peak;
  peak_t floor_high_r;
  peak_t floor_low_r;
  peak_t floor_r;
  logic  live_bank_r;

  always_comb begin
    live_peak = bank_peak_r[0][i_live==SEL_BANK1];
    for (int c = 0; c < CHAINS; c++) begin
      if (i_chain == CHAIN_W'(c)) live_peak = bank_peak_r[c][i_live==SEL_BANK1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_bank_r <= 1'b0;
      peak_ok_r   <= 1'b1;
    end else begin
      live_bank_r <= i_live != SEL_BYPASS;
      peak_ok_r   <= !live_bank_r || peak_r >= floor_r;
    end
  end

  // floor(live peak x floor / 2^16) in two 16 x 16 products
  always_ff @(posedge i_clk) begin
    floor_high_r <= peak_t'(live_peak[PEAK_W-1:HALF_W] * i_peak_floor);
    floor_low_r <= peak_t'(live_peak[HALF_W-1:0] * i_peak_floor);
    floor_r <= floor_high_r + (floor_low_r >> HALF_W);
  end

`ifndef SYNTHESIS
  logic add_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) add_pending_r <= 1'b0;
    else if (add_valid) add_pending_r <= 1'b1;
    else if (sum_ready) add_pending_r <= 1'b0;
  end

  a_commit_at_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_COMMIT |-> peak_ok_r);

  a_sum_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_ready |-> add_pending_r);
`endif

endmodule
