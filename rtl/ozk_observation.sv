module ozk_observation
  import ozk_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cap_cfg_t i_cap_cfg,
    // the step of the alignment serves the ILC engine only
    /* verilator lint_off UNUSEDSIGNAL */
    input align_t i_align,
    /* verilator lint_on UNUSEDSIGNAL */

    // receiver and chain taps
    input orx_stream_t i_orx,
    input tap_stream_t [CHAINS-1:0] i_tap,

    // steering
    input logic i_steer_req,
    input logic [CHAIN_W-1:0] i_steer_chain,
    output logic [CHAIN_W-1:0] o_orx_sel,
    output logic o_steer_ready,

    // playback position
    input logic [CAP_INDEX_W-1:0] i_play_index,
    input logic i_play_valid,
    input logic i_play_new,

    // capture control
    input logic i_cap_start,
    input logic i_cap_abort,
    input cap_mode_e i_cap_mode,
    input logic [3:0] i_cap_log2_n,
    input logic [2:0] i_cap_log2_l,
    input logic [CHAIN_W-1:0] i_cap_chain,
    input logic i_cap_use_strobe,
    output logic o_cap_busy,
    output logic o_cap_done,
    output logic o_cap_fail,
    output err_e o_cap_err,
    output reject_e o_cap_reason,
    output logic [REJECT_REASONS-1:0][REJECT_COUNT_W-1:0] o_reject_count,
    output logic o_obs_bank,

    // repetition checks outside the unit
    output orx_stream_t o_rep,
    output logic [CAP_INDEX_W-1:0] o_rep_index,
    output logic o_rep_first,
    output logic o_rep_last,
    output logic o_rep_decide,

    // alignment estimation on the committed capture
    input logic i_align_start,
    input search_window_t i_search_window,
    output logic o_align_busy,
    output logic o_align_done,
    output logic o_align_fail,
    output err_e o_align_err,
    output align_update_t o_align_update,
    input mag_t i_amp_threshold,
    output logic o_gain_extremes_valid,
    output loop_gain_t o_jmin,
    output loop_gain_t o_jmax,

    // conditioned read stream
    input logic i_cond_start,
    input cap_mem_e i_cond_play_buffer,
    input logic [3:0] i_cond_log2_n,
    input cap_mode_e i_cond_mode,
    input logic [2:0] i_cond_log2_l,
    output cond_stream_t o_cond,
    output logic o_cond_busy,

    // capture memory clients outside the unit
    input  cap_req_t       i_cap_play_req,
    output cap_rsp_t       o_cap_play_rsp,
    input  cap_req_t       i_cap_pass_req,
    output cap_rsp_t       o_cap_pass_rsp,
    input  cap_req_t       i_cap_apb_req,
    output cap_rsp_t       o_cap_apb_rsp,
    input  cap_req_t       i_cap_corr_req,
    output cap_rsp_t       o_cap_corr_rsp,
    output logic     [1:0] o_slot
);

  localparam int PROBE_LANES = 2;

  cap_req_t [CAP_CLIENTS-1:0] mem_req;
  cap_rsp_t [CAP_CLIENTS-1:0] mem_rsp;
  logic [REJECT_REASONS-1:0] rep_reject;
  logic blank_reject;
  logic slip_reject;
  logic word_valid;
  logic word_summed;
  logic [CAP_WORD_SAMPLES*2*ORX_W-1:0] orx_word;
  logic [OBS_WORD_W-1:0] sum_word;
  cap_req_t cond_ref_req;
  cap_rsp_t cond_ref_rsp;
  cap_req_t cond_obs_req;
  cap_rsp_t cond_obs_rsp;
  cap_req_t slip_ref_req;
  cap_rsp_t slip_ref_rsp;
  logic slip_ref_active;
  logic slip_owns_ref;
  logic [SLIP_LAGS-1:0][SLIP_PATTERN_W-1:0] slip_pattern;

  // steering
  ozk_obs_steer u_steer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_steer_req  (i_steer_req),
      .i_steer_chain(i_steer_chain),
      .i_settle     (i_cap_cfg.settle),
      .o_orx_sel    (o_orx_sel),
      .o_steer_ready(o_steer_ready)
  );

  // capture controller
  ozk_obs_capture #(
      .CHAINS(CHAINS)
  ) u_capture (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_settle      (i_cap_cfg.settle),
      .i_watchdog    (i_cap_cfg.watchdog),
      .i_reject_limit(i_cap_cfg.reject_limit),
      .i_start       (i_cap_start),
      .i_abort       (i_cap_abort),
      .i_mode        (i_cap_mode),
      .i_log2_n      (i_cap_log2_n),
      .i_log2_l      (i_cap_log2_l),
      .i_chain       (i_cap_chain),
      .i_use_strobe  (i_cap_use_strobe),
      .i_delay       (i_align.delay),
      .i_orx         (i_orx),
      .i_steer_ready (o_steer_ready),
      .i_tap         (i_tap),
      .i_play_index  (i_play_index),
      .i_play_valid  (i_play_valid),
      .i_play_new    (i_play_new),
      .o_rep         (o_rep),
      .o_rep_index   (o_rep_index),
      .o_rep_first   (o_rep_first),
      .o_rep_last    (o_rep_last),
      .o_rep_decide  (o_rep_decide),
      .i_rep_reject  (rep_reject),
      .o_word_valid  (word_valid),
      .o_word_summed (word_summed),
      .o_orx_word    (orx_word),
      .o_sum_word    (sum_word),
      .o_rd_req      (mem_req[CLIENT_CAPTURE_RD]),
      .i_rd_rsp      (mem_rsp[CLIENT_CAPTURE_RD]),
      .o_wr_req      (mem_req[CLIENT_CAPTURE_WR]),
      .i_wr_gnt      (mem_rsp[CLIENT_CAPTURE_WR].gnt),
      .o_busy        (o_cap_busy),
      .o_done        (o_cap_done),
      .o_fail        (o_cap_fail),
      .o_err         (o_cap_err),
      .o_reason      (o_cap_reason),
      .o_reject_count(o_reject_count),
      .o_obs_bank    (o_obs_bank)
  );

  // blanking check
  ozk_obs_blank u_blank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_threshold(i_cap_cfg.blank_threshold),
      .i_valid    (o_rep.valid),
      .i_pair     (o_rep.pair),
      .i_rep_first(o_rep_first),
      .o_blanked  (blank_reject)
  );

  logic [ALIGN_DELAY_W-1:0] slip_delay;
  logic slip_known;

  // slip check against REF once D is known, against the committed sum before
  ozk_obs_slip u_slip (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_cap_start && !o_cap_busy),
      .i_abort      (i_cap_abort || o_cap_fail),
      .i_mode       (i_cap_mode),
      .i_known      (slip_known),
      .i_delay      (slip_delay),
      .i_log2_n     (i_cap_log2_n),
      .i_pattern    (slip_pattern),
      .i_coherence  (i_cap_cfg.slip_coherence),
      .i_rep_valid  (o_rep.valid),
      .i_rep_first  (o_rep_first),
      .i_rep_last   (o_rep_last),
      .i_rep_index  (o_rep_index),
      .i_word_valid (word_valid),
      .i_word_summed(word_summed),
      .i_orx_word   (orx_word),
      .i_sum_word   (sum_word),
      .o_ref_req    (slip_ref_req),
      .i_ref_rsp    (slip_ref_rsp),
      .o_ref_active (slip_ref_active),
      .o_slip       (slip_reject)
  );

  always_comb begin
    rep_reject = '0;
    rep_reject[REJECT_BLANKING] = blank_reject;
    rep_reject[REJECT_SLIP] = slip_reject;
  end

  // delay search
  logic [3:0] last_log2_n_r;
  logic [2:0] last_log2_l_r;
  logic [CHAIN_W-1:0] last_chain_r;
  logic [CHAIN_W-1:0] align_chain_r;
  mag_t amp_threshold_r;
  logic search_busy;
  cap_req_t search_ref_req;
  cap_rsp_t search_ref_rsp;
  cap_req_t search_obs_req;
  cap_rsp_t search_obs_rsp;
  logic search_done;
  logic search_fail;
  logic [ALIGN_DELAY_W-1:0] search_delay;
  logic [ALIGN_FRAC_W-1:0] search_frac;
  logic search_pattern_valid;
  logic [SLIP_LAGS-1:0][SLIP_PATTERN_W-1:0] search_pattern;

  always_ff @(posedge i_clk) begin
    if (i_cap_start && !o_cap_busy) begin
      last_log2_n_r <= i_cap_log2_n;
      last_log2_l_r <= i_cap_log2_l;
      last_chain_r  <= i_cap_chain;
    end
    if (i_align_start && !o_align_busy) begin
      align_chain_r   <= last_chain_r;
      amp_threshold_r <= i_amp_threshold;
    end
  end

  ozk_obs_search u_search (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_align_start),
      .i_window       (i_search_window),
      .i_log2_n       (last_log2_n_r),
      .i_obs_bank     (o_obs_bank),
      .o_ref_req      (search_ref_req),
      .i_ref_rsp      (search_ref_rsp),
      .o_obs_req      (search_obs_req),
      .i_obs_rsp      (search_obs_rsp),
      .o_busy         (search_busy),
      .o_done         (search_done),
      .o_fail         (search_fail),
      .o_delay        (search_delay),
      .o_frac         (search_frac),
      .o_pattern_valid(search_pattern_valid),
      .o_pattern      (search_pattern)
  );

  // fractional refinement, gain and loop gain extremes on the conditioned read
  logic refine_busy;
  logic refine_done;
  logic refine_fail;
  logic refine_cond_start;
  logic [ALIGN_DELAY_W-1:0] refine_cond_delay;
  logic [ALIGN_FRAC_W-1:0] refine_cond_frac;
  logic refine_cond_probe;
  logic [PROBE_LANES-1:0][ALIGN_FRAC_W-1:0] probe_frac;
  logic [PROBE_LANES-1:0] probe_back;
  logic signed [PROBE_LANES-1:0][1:0][1:0][ADAPT_W-1:0] probe_pair;
  logic [ALIGN_DELAY_W-1:0] refine_delay;
  logic [ALIGN_FRAC_W-1:0] refine_frac;
  logic signed [ALIGN_GAIN_W-1:0] refine_gain_i;
  logic signed [ALIGN_GAIN_W-1:0] refine_gain_q;
  logic refine_extremes_valid;
  loop_gain_t refine_jmin;
  loop_gain_t refine_jmax;
  cond_stream_t cond_raw;
  logic cond_busy_raw;

  ozk_obs_refine #(
      .PROBE_LANES(PROBE_LANES)
  ) u_refine (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (search_done),
      .i_delay         (search_delay),
      .i_frac          (search_frac),
      .i_amp_threshold (amp_threshold_r),
      .o_cond_start    (refine_cond_start),
      .o_cond_delay    (refine_cond_delay),
      .o_cond_frac     (refine_cond_frac),
      .o_cond_probe    (refine_cond_probe),
      .o_probe_frac    (probe_frac),
      .o_probe_back    (probe_back),
      .i_cond          (cond_raw),
      .i_probe_pair    (probe_pair),
      .i_cond_busy     (cond_busy_raw),
      .o_busy          (refine_busy),
      .o_done          (refine_done),
      .o_fail          (refine_fail),
      .o_delay         (refine_delay),
      .o_frac          (refine_frac),
      .o_gain_i        (refine_gain_i),
      .o_gain_q        (refine_gain_q),
      .o_extremes_valid(refine_extremes_valid),
      .o_jmin          (refine_jmin),
      .o_jmax          (refine_jmax)
  );

  assign o_align_busy = search_busy || refine_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_align_done <= 1'b0;
      o_align_fail <= 1'b0;
      o_align_err <= ERR_NONE;
      o_align_update.valid <= 1'b0;
      o_gain_extremes_valid <= 1'b0;
    end else begin
      o_align_done <= refine_done;
      o_align_fail <= search_fail || refine_fail;
      o_align_update.valid <= refine_done || search_fail || refine_fail;
      o_gain_extremes_valid <= refine_done && refine_extremes_valid;
      if (search_fail || refine_fail) begin
        o_align_err <= ERR_OUT_OF_WINDOW;
      end else if (refine_done) begin
        o_align_err <= ERR_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (refine_done || search_fail || refine_fail) begin
      o_align_update.chain <= align_chain_r;
      o_align_update.value <= i_align;
      o_align_update.value.known <= refine_done;
      if (refine_done) begin
        o_align_update.value.delay  <= refine_delay;
        o_align_update.value.frac   <= refine_frac;
        o_align_update.value.gain_i <= refine_gain_i;
        o_align_update.value.gain_q <= refine_gain_q;
      end
    end
    if (refine_done) begin
      o_jmin <= refine_jmin;
      o_jmax <= refine_jmax;
    end
  end

  // lag pattern per chain for the slip check, flat until measured
  // sized for every chain number, so a chain index never needs truncating
  logic [MAX_CHAINS-1:0] pattern_valid_r;
  logic [MAX_CHAINS-1:0][SLIP_LAGS-1:0][SLIP_PATTERN_W-1:0] pattern_r;
  logic [MAX_CHAINS-1:0][ALIGN_DELAY_W-1:0] pattern_delay_r;

  logic found_pattern_valid_r;
  logic [ALIGN_DELAY_W-1:0] found_delay_r;
  logic [SLIP_LAGS-1:0][SLIP_PATTERN_W-1:0] found_pattern_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) found_pattern_valid_r <= 1'b0;
    else if (search_done) found_pattern_valid_r <= search_pattern_valid;
  end

  always_ff @(posedge i_clk) begin
    if (search_done) begin
      found_delay_r   <= search_delay;
      found_pattern_r <= search_pattern;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pattern_valid_r <= '0;
    end else if (refine_done || search_fail || refine_fail) begin
      pattern_valid_r[align_chain_r] <= refine_done && found_pattern_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (refine_done) begin
      pattern_r[align_chain_r] <= found_pattern_r;
      pattern_delay_r[align_chain_r] <= found_delay_r;
    end
  end

  // The check centres on the search lag while that lag is a neighbour of the
  // alignment in force, because an estimate just under a whole delay (65 and
  // 0.9996 for a plant at 66) would otherwise show its peak on lag +1. Any
  // other alignment, such as one written over APB, is checked around its
  // nearest whole sample with the flat pattern. A repetition that has not
  // slipped peaks symmetrically at lag 0 against the committed sum, so that
  // window always takes the flat pattern.
  logic pattern_near;
  logic use_pattern;
  logic live_lag;

  assign pattern_near = pattern_delay_r[i_cap_chain] == i_align.delay
      || pattern_delay_r[i_cap_chain] == i_align.delay + 1'b1;
  assign use_pattern = i_align.known && pattern_valid_r[i_cap_chain] && pattern_near;

  // A live capture has already taken D out of OBS, so its window lags REF
  // by the centre lag less D, which is 0 or 1.
  assign live_lag = use_pattern ? pattern_delay_r[i_cap_chain] != i_align.delay
      : i_align.frac[ALIGN_FRAC_W-1];

  always_comb begin
    if (i_cap_mode == CAP_MODE_LIVE) begin
      slip_delay = ALIGN_DELAY_W'(live_lag);
    end else if (use_pattern) begin
      slip_delay = pattern_delay_r[i_cap_chain];
    end else begin
      slip_delay = i_align.delay + ALIGN_DELAY_W'(i_align.frac[ALIGN_FRAC_W-1]);
    end
  end

  // A live shot with D below 9 is left unchecked, because the shot writes
  // each REF word too late for the check to read it. The loop delay includes
  // the actuator latency and is never that short.
  localparam int LIVE_SLIP_MIN_DELAY = 9;

  assign slip_known = i_align.known
      && (i_cap_mode != CAP_MODE_LIVE || i_align.delay >= ALIGN_DELAY_W'(LIVE_SLIP_MIN_DELAY));

  // equal lags reduce the slip rule to a moved lag maximum
  assign slip_pattern = use_pattern ? pattern_r[i_cap_chain]
      : {SLIP_LAGS{SLIP_PATTERN_W'(1 << (SLIP_PATTERN_W - 1))}};

  // The search reads REF and OBS on the conditioning slots, which are idle
  // while it runs, and the slip check borrows the REF one during a capture.
  assign slip_owns_ref = slip_ref_active && o_cap_busy;

  always_comb begin
    mem_req[CLIENT_COND_REF] = cond_ref_req;
    mem_req[CLIENT_COND_OBS] = cond_obs_req;
    if (search_busy) begin
      mem_req[CLIENT_COND_REF] = search_ref_req;
      mem_req[CLIENT_COND_OBS] = search_obs_req;
    end else if (slip_owns_ref) begin
      mem_req[CLIENT_COND_REF] = slip_ref_req;
    end
    search_ref_rsp = search_busy ? mem_rsp[CLIENT_COND_REF] : '0;
    search_obs_rsp = search_busy ? mem_rsp[CLIENT_COND_OBS] : '0;
    slip_ref_rsp   = slip_owns_ref && !search_busy ? mem_rsp[CLIENT_COND_REF] : '0;
    cond_ref_rsp   = slip_owns_ref || search_busy ? '0 : mem_rsp[CLIENT_COND_REF];
    cond_obs_rsp   = search_busy ? '0 : mem_rsp[CLIENT_COND_OBS];
  end

  // conditioned read stream, lent to the refinement while it runs
  localparam int GAIN_FRAC = 18;
  localparam logic signed [ALIGN_GAIN_W-1:0] UNIT_GAIN = ALIGN_GAIN_W'(1 << GAIN_FRAC);

  ozk_obs_cond #(
      .PROBE_LANES(PROBE_LANES)
  ) u_cond (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cond_start      (refine_busy ? refine_cond_start : i_cond_start),
      .i_cond_play_buffer(i_cond_play_buffer),
      .i_cond_log2_n     (refine_busy ? last_log2_n_r : i_cond_log2_n),
      .i_cond_mode       (refine_busy ? CAP_MODE_AVERAGED : i_cond_mode),
      .i_cond_log2_l     (refine_busy ? last_log2_l_r : i_cond_log2_l),
      .i_delay           (refine_busy ? refine_cond_delay : i_align.delay),
      .i_frac            (refine_busy ? refine_cond_frac : i_align.frac),
      .i_gain_i          (refine_busy ? UNIT_GAIN : i_align.gain_i),
      .i_gain_q          (refine_busy ? '0 : i_align.gain_q),
      .i_obs_bank        (o_obs_bank),
      .i_probe           (refine_busy && refine_cond_probe),
      .i_probe_frac      (probe_frac),
      .i_probe_back      (probe_back),
      .o_probe_pair      (probe_pair),
      .o_ref_req         (cond_ref_req),
      .i_ref_rsp         (cond_ref_rsp),
      .o_play_req        (mem_req[CLIENT_COND_PLAY]),
      .i_play_rsp        (mem_rsp[CLIENT_COND_PLAY]),
      .o_obs_req         (cond_obs_req),
      .i_obs_rsp         (cond_obs_rsp),
      .o_cond            (cond_raw),
      .o_busy            (cond_busy_raw)
  );

  always_comb begin
    o_cond = cond_raw;
    if (refine_busy) begin
      o_cond.valid = 1'b0;
      o_cond.first = 1'b0;
      o_cond.last  = 1'b0;
    end
  end

  assign o_cond_busy = cond_busy_raw && !refine_busy;

  // capture memory
  assign mem_req[CLIENT_PLAYBACK] = i_cap_play_req;
  assign mem_req[CLIENT_PASS_WR] = i_cap_pass_req;
  assign mem_req[CLIENT_APB] = i_cap_apb_req;
  assign mem_req[CLIENT_CORR] = i_cap_corr_req;

  assign o_cap_play_rsp = mem_rsp[CLIENT_PLAYBACK];
  assign o_cap_pass_rsp = mem_rsp[CLIENT_PASS_WR];
  assign o_cap_apb_rsp = mem_rsp[CLIENT_APB];
  assign o_cap_corr_rsp = mem_rsp[CLIENT_CORR];

  ozk_capture_mem u_mem (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (mem_req),
      .o_rsp  (mem_rsp),
      .o_slot (o_slot)
  );

`ifndef SYNTHESIS
  // highest REF word written by the live shot in progress
  logic live_r;
  logic ref_written_valid_r;
  logic [CAP_ADDR_W-1:0] ref_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      ref_written_valid_r <= 1'b0;
    end else if (i_cap_start && !o_cap_busy) begin
      live_r <= i_cap_mode == CAP_MODE_LIVE;
      ref_written_valid_r <= 1'b0;
    end else if (mem_rsp[CLIENT_CAPTURE_RD].gnt && mem_req[CLIENT_CAPTURE_RD].we) begin
      ref_written_valid_r <= 1'b1;
      ref_written_r <= mem_req[CLIENT_CAPTURE_RD].addr;
    end
  end

  a_live_ref_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live_r && slip_ref_rsp.gnt |-> ref_written_valid_r && slip_ref_req.addr <= ref_written_r);

  a_ref_slot_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slip_owns_ref && cond_busy_raw));

  a_stream_lent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refine_busy |-> !i_cond_start);

  a_search_slots_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      search_busy |-> !cond_busy_raw && !o_cap_busy && !slip_owns_ref);

  a_no_capture_in_refinement :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refine_busy |-> !i_cap_start);
`endif

endmodule
