module ozk_ilc_pass
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_abort,
    input ilc_pass_e i_kind,
    input logic [ILC_ITER_W-1:0] i_iteration,
    input cap_mem_e i_src,
    input cap_mem_e i_dst,
    input logic [3:0] i_log2_n,
    input logic [2:0] i_log2_l,
    input cap_mode_e i_mode,
    // verilator lint_off UNUSEDSIGNAL
    // the sequencer uses the other configuration fields, and first is implied by the index
    input ilc_cfg_t i_cfg,
    input align_t i_align,
    input logic [STEP_W-1:0] i_auto_step,
    input logic i_auto_known,
    input logic i_auto_busy,
    input loop_gain_t i_loop_jmax,

    output logic o_cond_start,
    output cap_mem_e o_cond_play_buffer,
    output logic [3:0] o_cond_log2_n,
    output cap_mode_e o_cond_mode,
    output logic [2:0] o_cond_log2_l,
    input cond_stream_t i_cond,
    // verilator lint_on UNUSEDSIGNAL

    output cap_req_t o_req,
    input  cap_rsp_t i_rsp,

    output logic o_busy,
    output logic o_done,
    output logic o_fail,
    output err_e o_err,
    output fp32_t o_err_norm,
    output fp32_t o_ref_norm,
    output logic [STEP_W-1:0] o_step_used,
    output logic [ILC_HALVING_W-1:0] o_halvings,
    output logic o_switch,
    output cap_mem_e o_switch_buffer
);

  localparam int LANES = 2;
  localparam int LIMIT_W = MAG_W + 1;
  localparam int ENERGY_W = 2 * ADAPT_W;
  localparam int ERROR_W = ADAPT_W + 1;
  localparam int MANT_W = 24;
  localparam int MSB_W = $clog2(NORM_W);
  localparam int TAG_W = 1 + CAP_INDEX_W;
  localparam int ERROR_MAX = 2 ** (ADAPT_W - 1) - 1;
  localparam int FIRST_CHECKED_ITERATION = 2;
  localparam int STEP_FRAC_BITS = 13;
  localparam int BOUND_W = STEP_W + LOOP_GAIN_W;
  localparam int STREAM_WATCHDOG = 256;
  localparam int WATCHDOG_W = $clog2(STREAM_WATCHDOG);

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_PREP   = 3'd1,
    STATE_START  = 3'd2,
    STATE_STREAM = 3'd3,
    STATE_CHECK  = 3'd4,
    STATE_DRAIN  = 3'd5
  } state_e;

  typedef logic signed [ERROR_W-1:0] error_t;

  let saturate_error(value) =
      adapt_sample_t'(value > error_t'(ERROR_MAX) ? error_t'(ERROR_MAX) :
                      value < -error_t'(ERROR_MAX) ? -error_t'(ERROR_MAX) : value);

  state_e state_r;

  // pass parameters, latched at start
  ilc_pass_e kind_r;
  logic [ILC_ITER_W-1:0] iteration_r;
  cap_mem_e src_r;
  cap_mem_e dst_r;
  logic [3:0] log2_n_r;
  logic [2:0] log2_l_r;
  cap_mode_e mode_r;
  logic gain_law_r;
  logic auto_r;
  logic [STEP_W-1:0] gamma_r;
  logic [STEP_W-1:0] beta_r;
  logic [STEP_W-1:0] init_gain_r;
  logic [STEP_W-1:0] rho_r;
  logic [MAG_W-1:0] threshold_r;
  logic [MAG_W-1:0] pa_max_r;
  loop_gain_t loop_jmax_r;

  logic step_wait;
  logic take_auto;

  assign step_wait = auto_r && kind_r == PASS_UPDATE && i_auto_busy;
  assign take_auto = state_r == STATE_PREP && !step_wait && auto_r && kind_r == PASS_UPDATE && i_auto_known;

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start) begin
      kind_r <= i_kind;
      iteration_r <= i_iteration;
      src_r <= i_src;
      dst_r <= i_dst;
      log2_n_r <= i_log2_n;
      log2_l_r <= i_log2_l;
      mode_r <= i_mode;
      gain_law_r <= i_cfg.gain_law;
      auto_r <= i_cfg.auto_step;
      gamma_r <= i_align.step;
      beta_r <= i_cfg.beta;
      init_gain_r <= i_cfg.init_gain;
      rho_r <= i_cfg.rho;
      threshold_r <= i_cfg.amp_threshold;
      pa_max_r <= i_cfg.pa_max;
      loop_jmax_r <= i_loop_jmax;
    end else if (take_auto) begin
      gamma_r <= i_auto_step;
    end
  end

  // limits, with one Q1.15 LSB held back for the playback rounding
  logic [MAG_W-1:0] pa_reduced_r;
  logic [2*MAG_W-1:0] threshold_square_r;
  logic [LIMIT_W-1:0] limit_r;
  logic [ENERGY_W-1:0] limit_sq_r;
  logic [ENERGY_W-1:0] threshold_sq_r;

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_PREP) begin
      pa_reduced_r <= pa_max_r == '0 ? '0 : pa_max_r - 1'b1;
      threshold_square_r <= threshold_r * threshold_r;
    end
    if (state_r == STATE_START) begin
      limit_r <= {pa_reduced_r, 1'b0};
      limit_sq_r <= ENERGY_W'(pa_reduced_r * pa_reduced_r) << 2;
      threshold_sq_r <= ENERGY_W'(threshold_square_r) << 2;
    end
  end

  // steps in force for this run of the pass
  logic [ILC_HALVING_W-1:0] halvings_r;
  logic [STEP_W-1:0] law_gamma_r;
  logic [STEP_W-1:0] law_beta_r;
  logic law_gain_r;
  logic law_clip_r;
  logic writes_r;
  logic [STEP_W-1:0] run_step_r;

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_START) begin
      law_beta_r <= beta_r >> halvings_r;
      law_gain_r <= kind_r == PASS_UPDATE && gain_law_r;
      law_clip_r <= kind_r == PASS_INIT || kind_r == PASS_UPDATE;
      writes_r   <= kind_r != PASS_NMSE;
      unique case (kind_r)
        PASS_INIT:   law_gamma_r <= init_gain_r;
        PASS_UPDATE: law_gamma_r <= gamma_r >> halvings_r;
        PASS_TRACK:  law_gamma_r <= gamma_r;
        PASS_NMSE:   law_gamma_r <= '0;
      endcase
      if (kind_r == PASS_UPDATE)
        run_step_r <= gain_law_r ? beta_r >> halvings_r : gamma_r >> halvings_r;
      else run_step_r <= gamma_r;
    end
  end

  // step bound, step * jmax > init_gain << 13, settled two clocks into the stream
  logic bound_applies_r;
  logic [BOUND_W-1:0] bound_product_r;
  logic bound_exceeded_r;

  always_ff @(posedge i_clk) begin
    bound_product_r <= law_gamma_r * loop_jmax_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_applies_r  <= 1'b0;
      bound_exceeded_r <= 1'b0;
    end else begin
      if (state_r == STATE_START)
        bound_applies_r <= kind_r == PASS_UPDATE && !gain_law_r && loop_jmax_r != '0;
      bound_exceeded_r <= bound_applies_r && bound_product_r > (BOUND_W'(init_gain_r) << STEP_FRAC_BITS);
    end
  end

  // abort and stream watchdog
  logic timeout;
  logic stop;
  logic holding;
  logic stream_ended_r;
  logic [WATCHDOG_W-1:0] wait_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == STATE_START) begin
      stream_ended_r <= 1'b0;
      wait_count_r   <= '0;
    end else if (state_r == STATE_STREAM) begin
      if (i_cond.valid) begin
        wait_count_r <= '0;
        if (i_cond.last) stream_ended_r <= 1'b1;
      end else if (!stream_ended_r) begin
        wait_count_r <= wait_count_r + 1'b1;
      end
    end
  end

  assign timeout = state_r == STATE_STREAM && !stream_ended_r && !i_cond.valid
      && wait_count_r == WATCHDOG_W'(STREAM_WATCHDOG - 1);
  assign stop = i_abort || timeout;
  assign holding = o_req.req && !i_rsp.gnt;

  // input stage
  logic in_valid_r;
  logic in_last_r;
  logic [CAP_INDEX_W-1:0] in_index_r;
  logic [1:0] in_use_r;
  adapt_pair_t in_ref_r;
  adapt_pair_t in_play_r;
  adapt_pair_t in_obs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_valid_r <= 1'b0;
    else in_valid_r <= state_r == STATE_STREAM && i_cond.valid && !stop;
  end

  always_ff @(posedge i_clk) begin
    in_last_r  <= i_cond.last;
    in_index_r <= i_cond.index;
    in_use_r   <= i_cond.use_sample;
    in_ref_r   <= i_cond.ref_pair;
    in_play_r  <= i_cond.play_pair;
    in_obs_r   <= i_cond.obs_pair;
  end

  // error, masks and operand select
  logic sel_valid_r;
  logic sel_last_r;
  logic [CAP_INDEX_W-1:0] sel_index_r;
  adapt_pair_t sel_error_r;
  adapt_pair_t sel_play_r;
  adapt_pair_t sel_obs_r;
  adapt_pair_t sel_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sel_valid_r <= 1'b0;
    else sel_valid_r <= in_valid_r && !stop;
  end

  always_ff @(posedge i_clk) begin
    sel_last_r  <= in_last_r;
    sel_index_r <= in_index_r;
    sel_obs_r   <= in_obs_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!in_use_r[lane]) begin
        sel_error_r[lane] <= '0;
        sel_ref_r[lane]   <= '0;
      end else if (kind_r == PASS_INIT) begin
        sel_error_r[lane] <= in_ref_r[lane];
        sel_ref_r[lane]   <= in_ref_r[lane];
      end else begin
        sel_error_r[lane].i <= saturate_error(
            error_t'(in_ref_r[lane].i) - error_t'(in_obs_r[lane].i)
        );
        sel_error_r[lane].q <= saturate_error(
            error_t'(in_ref_r[lane].q) - error_t'(in_obs_r[lane].q)
        );
        sel_ref_r[lane] <= in_ref_r[lane];
      end
      sel_play_r[lane] <= kind_r == PASS_UPDATE ? in_play_r[lane] : '0;
    end
  end

  // norms
  logic clear;
  logic norm_clear;
  logic flush;
  logic error_done;
  logic ref_done;
  fp32_t error_norm;
  fp32_t ref_norm;
  logic error_zero;
  logic [MSB_W-1:0] error_msb;
  logic [MANT_W-1:0] error_mant;

  assign clear = state_r == STATE_START;
  assign norm_clear = clear || stop;
  assign flush = sel_valid_r && sel_last_r;

  ozk_norm_acc u_error_norm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(norm_clear),
      .i_valid(sel_valid_r),
      .i_pair (sel_error_r),
      .i_flush(flush),
      .o_done (error_done),
      .o_norm (error_norm),
      .o_zero (error_zero),
      .o_msb  (error_msb),
      .o_mant (error_mant)
  );

  // verilator lint_off PINCONNECTEMPTY
  // the reference norm is reported only, never compared
  ozk_norm_acc u_ref_norm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(norm_clear),
      .i_valid(sel_valid_r),
      .i_pair (sel_ref_r),
      .i_flush(flush),
      .o_done (ref_done),
      .o_norm (ref_norm),
      .o_zero (),
      .o_msb  (),
      .o_mant ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // learning law and clip
  logic law_valid;
  logic [TAG_W-1:0] law_tag;
  adapt_pair_t law_sample;
  logic law_last;
  logic [CAP_INDEX_W-1:0] law_index;

  ozk_ilc_law #(
      .TAG_W(TAG_W)
  ) u_law (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (stop),
      .i_gain_law    (law_gain_r),
      .i_clip        (law_clip_r),
      .i_gamma       (law_gamma_r),
      .i_beta        (law_beta_r),
      .i_threshold_sq(threshold_sq_r),
      .i_limit       (limit_r),
      .i_limit_sq    (limit_sq_r),
      .i_valid       (sel_valid_r),
      .i_tag         ({sel_last_r, sel_index_r}),
      .i_error       (sel_error_r),
      .i_play        (sel_play_r),
      .i_obs         (sel_obs_r),
      .o_valid       (law_valid),
      .o_tag         (law_tag),
      .o_sample      (law_sample)
  );

  assign {law_last, law_index} = law_tag;

  // writes
  logic writer_idle;

  ozk_ilc_writer u_writer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_abort(stop),
      .i_mem  (dst_r),
      .i_valid(law_valid && writes_r && !stop),
      .i_index(law_index),
      .i_pair (law_sample),
      .o_req  (o_req),
      .i_rsp  (i_rsp),
      .o_idle (writer_idle)
  );

  // end of stream
  logic law_done_r;
  logic error_done_r;
  logic ref_done_r;
  logic stream_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || stop) begin
      law_done_r   <= 1'b0;
      error_done_r <= 1'b0;
      ref_done_r   <= 1'b0;
    end else begin
      if (law_valid && law_last) law_done_r <= 1'b1;
      if (error_done) error_done_r <= 1'b1;
      if (ref_done) ref_done_r <= 1'b1;
    end
  end

  assign stream_done = state_r == STATE_STREAM && law_done_r && error_done_r && ref_done_r && writer_idle;

  // divergence check against the reference norm
  logic reference_valid_r;
  logic reference_zero_r;
  logic [MSB_W-1:0] reference_msb_r;
  logic [MANT_W-1:0] reference_mant_r;
  logic check_valid;
  logic diverged;
  logic lower;
  logic checked;
  logic detected;
  logic keep_reference;
  logic reference_doubled;

  ozk_ilc_diverge u_diverge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (stop),
      .i_start         (stream_done && checked),
      .i_rho           (rho_r),
      .i_error_zero    (error_zero),
      .i_error_msb     (error_msb),
      .i_error_mant    (error_mant),
      .i_reference_zero(reference_zero_r),
      .i_reference_msb (reference_msb_r),
      .i_reference_mant(reference_mant_r),
      .o_valid         (check_valid),
      .o_diverged      (diverged),
      .o_lower         (lower)
  );

  assign checked = kind_r == PASS_UPDATE && iteration_r >= ILC_ITER_W'(FIRST_CHECKED_ITERATION) && reference_valid_r;
  assign detected = bound_exceeded_r || (checked && diverged);

  // smallest norm since iteration 2, or the norm of a detecting pass
  assign keep_reference = kind_r == PASS_UPDATE
      && (!checked || detected || lower || iteration_r == ILC_ITER_W'(FIRST_CHECKED_ITERATION));

  // E(1) is stored doubled because u(1) holds none of the ORx noise that the
  // step feeds into u(2), so a stable loop can raise E(2) to almost 5 * E(1)
  assign reference_doubled = iteration_r < ILC_ITER_W'(FIRST_CHECKED_ITERATION);

  // sequence
  logic ending;
  logic drain_fail_r;

  assign ending = state_r == STATE_CHECK && (check_valid || !checked) && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      halvings_r <= '0;
      reference_valid_r <= 1'b0;
      drain_fail_r <= 1'b0;
      o_done <= 1'b0;
      o_fail <= 1'b0;
      o_err <= ERR_NONE;
      o_switch <= 1'b0;
      o_step_used <= '0;
      o_err_norm <= '0;
      o_ref_norm <= '0;
    end else begin
      o_done   <= 1'b0;
      o_fail   <= 1'b0;
      o_switch <= 1'b0;

      case (state_r)
        STATE_IDLE: begin
          if (i_start) begin
            state_r <= STATE_PREP;
            if (i_kind == PASS_UPDATE && i_iteration < ILC_ITER_W'(FIRST_CHECKED_ITERATION)) begin
              halvings_r <= '0;
              reference_valid_r <= 1'b0;
            end
          end
        end

        STATE_PREP: begin
          if (!step_wait) state_r <= STATE_START;
        end

        STATE_START: state_r <= STATE_STREAM;

        STATE_STREAM: begin
          if (stream_done) state_r <= STATE_CHECK;
        end

        STATE_CHECK: begin
          if (ending && detected && halvings_r == '0) begin
            state_r <= STATE_START;
            halvings_r <= halvings_r + 1'b1;
          end else if (ending) begin
            state_r <= STATE_IDLE;
            o_err_norm <= error_norm;
            o_ref_norm <= ref_norm;
            if (kind_r == PASS_UPDATE || kind_r == PASS_TRACK) o_step_used <= run_step_r;
            if (detected) begin
              o_fail <= 1'b1;
              o_err  <= ERR_DIVERGED;
            end else begin
              o_done <= 1'b1;
              if (kind_r == PASS_UPDATE) begin
                o_switch <= 1'b1;
                reference_valid_r <= 1'b1;
              end
            end
          end
        end

        STATE_DRAIN: begin
          if (!holding) begin
            state_r <= STATE_IDLE;
            drain_fail_r <= 1'b0;
            if (drain_fail_r) begin
              o_fail <= 1'b1;
              o_err  <= ERR_CAP_WATCHDOG;
            end
          end
        end

        default: state_r <= STATE_IDLE;
      endcase

      // a write request still waiting for its slot must be held until granted
      if (timeout) begin
        state_r <= holding ? STATE_DRAIN : STATE_IDLE;
        drain_fail_r <= holding;
        if (!holding) begin
          o_fail <= 1'b1;
          o_err  <= ERR_CAP_WATCHDOG;
        end
      end

      if (i_abort) begin
        state_r <= holding ? STATE_DRAIN : STATE_IDLE;
        halvings_r <= '0;
        reference_valid_r <= 1'b0;
        drain_fail_r <= 1'b0;
        o_fail <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ending && keep_reference) begin
      reference_zero_r <= error_zero;
      reference_msb_r  <= error_msb + MSB_W'(reference_doubled);
      reference_mant_r <= error_mant;
    end
  end

  assign o_busy = state_r != STATE_IDLE;
  assign o_halvings = halvings_r;
  assign o_switch_buffer = dst_r;

  assign o_cond_start = state_r == STATE_START;
  assign o_cond_play_buffer = src_r;
  assign o_cond_log2_n = log2_n_r;
  assign o_cond_mode = mode_r;
  assign o_cond_log2_l = log2_l_r;

`ifndef SYNTHESIS
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == STATE_IDLE;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  // the read stream delivers one pair per clock from a word boundary
  logic stream_seen_first_r;
  logic stream_seen_last_r;
  logic [CAP_INDEX_W-1:0] stream_next_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      stream_seen_first_r <= 1'b0;
      stream_seen_last_r  <= 1'b0;
    end else if (i_cond.valid) begin
      stream_seen_first_r <= 1'b1;
      if (i_cond.last) stream_seen_last_r <= 1'b1;
    end
    stream_next_index_r <= i_cond.index + CAP_INDEX_W'(2);
  end

  // the stream of a stopped pass may still run out while the engine is idle
  logic stray_allowed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stray_allowed_r <= 1'b0;
    else if (stop) stray_allowed_r <= 1'b1;
    else if (clear) stray_allowed_r <= 1'b0;
  end

  property p_stream_only_when_running;
    @(posedge i_clk) disable iff (!i_rst_n) i_cond.valid |->
      (state_r == STATE_STREAM && !stream_seen_last_r) || (stray_allowed_r && state_r inside {STATE_IDLE, STATE_DRAIN});
  endproperty
  a_stream_only_when_running :
  assert property (p_stream_only_when_running);

  property p_stream_word_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) i_cond.valid && !stream_seen_first_r |-> i_cond.index[2:0] == '0;
  endproperty
  a_stream_word_aligned :
  assert property (p_stream_word_aligned);

  property p_stream_one_pair_per_clock;
    @(posedge i_clk) disable iff (!i_rst_n) stream_seen_first_r && !stream_seen_last_r && state_r == STATE_STREAM
      |-> i_cond.valid && i_cond.index == stream_next_index_r;
  endproperty
  a_stream_one_pair_per_clock :
  assert property (p_stream_one_pair_per_clock);

  // every pair that enters leaves the law pipeline
  logic [CAP_INDEX_W:0] pairs_in_r;
  logic [CAP_INDEX_W:0] pairs_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      pairs_in_r  <= '0;
      pairs_out_r <= '0;
    end else begin
      pairs_in_r  <= pairs_in_r + (CAP_INDEX_W + 1)'(sel_valid_r);
      pairs_out_r <= pairs_out_r + (CAP_INDEX_W + 1)'(law_valid);
    end
  end

  // the bound has seen the step of this run before the pass ends
  logic [1:0] bound_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == STATE_START) bound_age_r <= '0;
    else if (bound_age_r != 2'd3) bound_age_r <= bound_age_r + 1'b1;
  end

  property p_bound_settled;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == STATE_CHECK |-> bound_age_r >= 2'd2;
  endproperty
  a_bound_settled :
  assert property (p_bound_settled);

  property p_bound_linear_update;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == STATE_CHECK && bound_exceeded_r |->
      kind_r == PASS_UPDATE && !gain_law_r && loop_jmax_r != '0;
  endproperty
  a_bound_linear_update :
  assert property (p_bound_linear_update);

  property p_nothing_lost;
    @(posedge i_clk) disable iff (!i_rst_n) stream_done |-> pairs_in_r == pairs_out_r;
  endproperty
  a_nothing_lost :
  assert property (p_nothing_lost);
`endif

endmodule
