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
    input  logic  i_decide_pass
);

  // live segments of each set in TRACK
  localparam int SEGMENTS = 8;
  localparam int SEG_W = 3;
  localparam int LIVE = 0;
  localparam int CAND = 1;

  typedef enum logic [4:0] {
    TR_IDLE        = 5'd0,
    TR_NEXT        = 5'd1,
    TR_ARM         = 5'd2,
    TR_ARM_WAIT    = 5'd3,
    TR_RUN         = 5'd4,
    TR_BACK        = 5'd5,
    TR_BACK_WAIT   = 5'd6,
    TR_BACK_RUN    = 5'd7,
    TR_CAP         = 5'd8,
    TR_CAP_RUN     = 5'd9,
    TR_NMSE        = 5'd10,
    TR_NMSE_RUN    = 5'd11,
    TR_POOL        = 5'd12,
    TR_POOL_RUN    = 5'd13,
    TR_NOISE       = 5'd14,
    TR_NOISE_ADD   = 5'd15,
    TR_NOISE_MUL   = 5'd16,
    TR_CORRECT     = 5'd17,
    TR_CORRECT_RUN = 5'd18,
    TR_REPORT_LIVE = 5'd19,
    TR_REPORT_CAND = 5'd20,
    TR_DECIDE      = 5'd21,
    TR_DECIDE_RUN  = 5'd22,
    TR_COMMIT      = 5'd23,
    TR_COMMIT_RUN  = 5'd24
  } trial_state_e;

  trial_state_e state_r, state_nxt;
  logic stop_r, stop_nxt;
  logic pooled_r;
  logic verified_r, verified_nxt;
  logic commit_r, commit_nxt;
  logic low_drive_r, low_drive_nxt;
  logic peak_ok_r;
  logic done_r, done_nxt;
  logic fail_r, fail_nxt;
  err_e err_r, err_nxt;
  logic [SEG_W-1:0] seg_r, seg_nxt;
  logic cand_on_r, cand_on_nxt;
  logic want_cand;
  logic op_pending;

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

  assign op_pending = state_r == TR_ARM_WAIT || state_r == TR_BACK_WAIT || state_r == TR_COMMIT_RUN;

  // segments 0, 3, 4 and 7 score the candidate, 1, 2, 5 and 6 the live set
  assign want_cand = !pooled_r || seg_r[0] == seg_r[1];

  always_comb begin
    state_nxt = state_r;
    stop_nxt = stop_r || (i_stop && state_r != TR_IDLE);
    verified_nxt = verified_r;
    commit_nxt = commit_r;
    low_drive_nxt = low_drive_r;
    done_nxt = 1'b0;
    fail_nxt = 1'b0;
    err_nxt = err_r;
    seg_nxt = seg_r;
    cand_on_nxt = cand_on_r;
    o_bank_op = BANK_OP_NONE;
    o_cap_start = 1'b0;
    o_pass_start = 1'b0;
    o_decide_start = 1'b0;
    add_valid = 1'b0;

    case (state_r)
      TR_IDLE: begin
        stop_nxt = 1'b0;
        if (i_start) begin
          verified_nxt = 1'b0;
          commit_nxt = 1'b0;
          low_drive_nxt = 1'b0;
          seg_nxt = '0;
          cand_on_nxt = 1'b0;
          state_nxt = TR_NEXT;
        end
      end

      TR_NEXT: begin
        if (want_cand && !cand_on_r) state_nxt = TR_ARM;
        else if (!want_cand && cand_on_r) state_nxt = TR_BACK;
        else state_nxt = TR_CAP;
      end

      // never arm while the LUT generator or the solver can still write
      TR_ARM: begin
        if (i_shadow_open && !i_writing) begin
          o_bank_op = BANK_OP_TRIAL;
          state_nxt = TR_ARM_WAIT;
        end
      end

      TR_ARM_WAIT: begin
        if (i_bank_op_done) begin
          if (i_bank_op_ok) begin
            state_nxt = TR_RUN;
          end else begin
            fail_nxt  = 1'b1;
            err_nxt   = ERR_REFUSED_WRITE;
            state_nxt = TR_IDLE;
          end
        end
      end

      // the flip lands at a frame strobe, or after the strobe timeout
      TR_RUN: begin
        if (i_running) begin
          cand_on_nxt = 1'b1;
          state_nxt   = TR_CAP;
        end
      end

      // back to the live set for its segment, without a log entry
      TR_BACK: begin
        o_bank_op = BANK_OP_ABORT;
        state_nxt = TR_BACK_WAIT;
      end

      TR_BACK_WAIT: begin
        if (i_bank_op_done) begin
          cand_on_nxt = 1'b0;
          state_nxt   = TR_BACK_RUN;
        end
      end

      TR_BACK_RUN: begin
        if (i_live_restored) state_nxt = TR_CAP;
      end

      TR_CAP: begin
        if (!i_cap_busy) begin
          o_cap_start = 1'b1;
          state_nxt   = TR_CAP_RUN;
        end
      end

      TR_CAP_RUN: begin
        if (i_cap_fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_cap_err;
          state_nxt = TR_IDLE;
        end else if (i_cap_done) begin
          if (cand_on_r) verified_nxt = 1'b1;
          state_nxt = TR_NMSE;
        end
      end

      TR_NMSE: begin
        if (!i_pass_busy) begin
          o_pass_start = 1'b1;
          state_nxt = TR_NMSE_RUN;
        end
      end

      TR_NMSE_RUN: begin
        if (i_pass_fail) begin
          fail_nxt  = 1'b1;
          err_nxt   = i_pass_err;
          state_nxt = TR_IDLE;
        end else if (i_pass_done) begin
          if (pooled_r) begin
            state_nxt = TR_POOL;
          end else if (seg_r != '0) begin
            state_nxt = TR_NOISE;
          end else if (i_log2_l != '0) begin
            seg_nxt   = SEG_W'(1);
            state_nxt = TR_CAP;
          end else begin
            state_nxt = TR_DECIDE;
          end
        end
      end

      // pooled norms of the set just scored
      TR_POOL: begin
        add_valid = 1'b1;
        state_nxt = TR_POOL_RUN;
      end

      TR_POOL_RUN: begin
        if (sum_ready) begin
          seg_nxt   = seg_r + 1'b1;
          state_nxt = seg_r == SEG_W'(SEGMENTS - 1) ? TR_CORRECT : TR_NEXT;
        end
      end

      // noise energy from the single repetition against the average of L
      TR_NOISE: begin
        add_valid = 1'b1;
        state_nxt = TR_NOISE_ADD;
      end

      TR_NOISE_ADD: begin
        if (sum_ready) state_nxt = TR_NOISE_MUL;
      end

      TR_NOISE_MUL: begin
        if (product_valid) state_nxt = TR_DECIDE;
      end

      // noise removed from both pools, its uncertainty added to the candidate
      TR_CORRECT: begin
        add_valid = 1'b1;
        state_nxt = TR_CORRECT_RUN;
      end

      TR_CORRECT_RUN: begin
        if (sum_ready) state_nxt = TR_REPORT_LIVE;
      end

      TR_REPORT_LIVE: state_nxt = TR_REPORT_CAND;

      TR_REPORT_CAND: state_nxt = TR_DECIDE;

      TR_DECIDE: begin
        o_decide_start = 1'b1;
        state_nxt = TR_DECIDE_RUN;
      end

      TR_DECIDE_RUN: begin
        if (i_decide_done) begin
          commit_nxt = i_decide_pass && peak_ok_r;
          low_drive_nxt = i_decide_pass && !peak_ok_r;
          state_nxt = TR_COMMIT;
        end
      end

      // The bank manager logs a rollback itself. A low-drive rollback is sent as
      // ABORT, which rolls back without a log entry, and the sequencer logs it.
      TR_COMMIT: begin
        if (commit_r) o_bank_op = BANK_OP_COMMIT;
        else if (low_drive_r) o_bank_op = BANK_OP_ABORT;
        else o_bank_op = BANK_OP_ROLLBACK;
        state_nxt = TR_COMMIT_RUN;
      end

      TR_COMMIT_RUN: begin
        if (i_bank_op_done) begin
          done_nxt  = 1'b1;
          state_nxt = TR_IDLE;
        end
      end

      default: state_nxt = TR_IDLE;
    endcase

    // a stop waits for a bank request in flight, so its answer is not lost
    if (stop_nxt && state_r != TR_IDLE && (!op_pending || i_bank_op_done)) begin
      state_nxt = TR_IDLE;
      done_nxt = 1'b0;
      fail_nxt = 1'b0;
      o_bank_op = BANK_OP_NONE;
      o_cap_start = 1'b0;
      o_pass_start = 1'b0;
      o_decide_start = 1'b0;
      add_valid = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TR_IDLE;
      stop_r <= 1'b0;
      pooled_r <= 1'b0;
      verified_r <= 1'b0;
      commit_r <= 1'b0;
      low_drive_r <= 1'b0;
      done_r <= 1'b0;
      fail_r <= 1'b0;
      err_r <= ERR_NONE;
      seg_r <= '0;
      cand_on_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      stop_r  <= stop_nxt;
      if (state_r == TR_IDLE && i_start) pooled_r <= i_pooled;
      verified_r <= verified_nxt;
      commit_r <= commit_nxt;
      low_drive_r <= low_drive_nxt;
      done_r <= done_nxt;
      fail_r <= fail_nxt;
      err_r <= err_nxt;
      seg_r <= seg_nxt;
      cand_on_r <= cand_on_nxt;
    end
  end

  assign o_busy = state_r != TR_IDLE;
  assign o_done = done_r;
  assign o_commit = commit_r;
  assign o_fail = fail_r;
  assign o_err = err_r;
  assign o_verified = verified_r;
  assign o_low_drive = low_drive_r;
  assign o_single = state_r != TR_IDLE && !pooled_r && seg_r != '0;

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

  phase_e phase;
  phase_e fail_phase_r;

  always_comb begin
    case (state_r)
      TR_CAP, TR_CAP_RUN, TR_NMSE, TR_NMSE_RUN, TR_POOL, TR_POOL_RUN, TR_NOISE, TR_NOISE_ADD,
          TR_NOISE_MUL:
      phase = PHASE_VERIFY;
      TR_CORRECT, TR_CORRECT_RUN, TR_REPORT_LIVE, TR_REPORT_CAND, TR_DECIDE, TR_DECIDE_RUN,
          TR_COMMIT, TR_COMMIT_RUN:
      phase = PHASE_DECIDE;
      default: phase = PHASE_TRIAL;
    endcase
  end

  // the failure is reported from idle, with the phase it happened in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fail_phase_r <= PHASE_TRIAL;
    else if (fail_nxt) fail_phase_r <= phase;
  end

  assign o_phase = state_r == TR_IDLE && fail_r ? fail_phase_r : phase;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == TR_IDLE);

  a_commit_after_verification :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_COMMIT |-> verified_r && i_running);

  a_trial_not_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_TRIAL |-> i_shadow_open && !i_writing);

  a_commit_at_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_COMMIT |-> peak_ok_r);

  a_pool_back_to_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TR_BACK |-> pooled_r && seg_r != '0);

  a_decide_on_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_decide_start |-> cand_on_r);

  a_decide_from_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decide_start |-> state_r == TR_DECIDE && !stop_nxt);
`endif

endmodule
