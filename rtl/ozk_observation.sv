module ozk_observation
  import ozk_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,
    // The slip coherence serves the slip check outside the unit, and the
    // known flag and step of the alignment serve the sequencer and ILC engine.
    /* verilator lint_off UNUSEDSIGNAL */
    input cap_cfg_t i_cap_cfg,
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
    input logic [REJECT_REASONS-1:0] i_rep_reject,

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
    input  cap_req_t       i_cap_search_req,
    output cap_rsp_t       o_cap_search_rsp,
    input  cap_req_t       i_cap_corr_req,
    output cap_rsp_t       o_cap_corr_rsp,
    output logic     [1:0] o_slot
);

  cap_req_t [CAP_CLIENTS-1:0] mem_req;
  cap_rsp_t [CAP_CLIENTS-1:0] mem_rsp;
  logic [REJECT_REASONS-1:0] rep_reject;
  logic blank_reject;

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

  always_comb begin
    rep_reject = i_rep_reject;
    rep_reject[REJECT_BLANKING] = i_rep_reject[REJECT_BLANKING] || blank_reject;
  end

  // conditioned read stream
  ozk_obs_cond u_cond (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cond_start      (i_cond_start),
      .i_cond_play_buffer(i_cond_play_buffer),
      .i_cond_log2_n     (i_cond_log2_n),
      .i_cond_mode       (i_cond_mode),
      .i_cond_log2_l     (i_cond_log2_l),
      .i_delay           (i_align.delay),
      .i_frac            (i_align.frac),
      .i_gain_i          (i_align.gain_i),
      .i_gain_q          (i_align.gain_q),
      .i_obs_bank        (o_obs_bank),
      .o_ref_req         (mem_req[CLIENT_COND_REF]),
      .i_ref_rsp         (mem_rsp[CLIENT_COND_REF]),
      .o_play_req        (mem_req[CLIENT_COND_PLAY]),
      .i_play_rsp        (mem_rsp[CLIENT_COND_PLAY]),
      .o_obs_req         (mem_req[CLIENT_COND_OBS]),
      .i_obs_rsp         (mem_rsp[CLIENT_COND_OBS]),
      .o_cond            (o_cond),
      .o_busy            (o_cond_busy)
  );

  // capture memory
  assign mem_req[CLIENT_PLAYBACK] = i_cap_play_req;
  assign mem_req[CLIENT_PASS_WR] = i_cap_pass_req;
  assign mem_req[CLIENT_APB] = i_cap_apb_req;
  assign mem_req[CLIENT_SEARCH] = i_cap_search_req;
  assign mem_req[CLIENT_CORR] = i_cap_corr_req;

  assign o_cap_play_rsp = mem_rsp[CLIENT_PLAYBACK];
  assign o_cap_pass_rsp = mem_rsp[CLIENT_PASS_WR];
  assign o_cap_apb_rsp = mem_rsp[CLIENT_APB];
  assign o_cap_search_rsp = mem_rsp[CLIENT_SEARCH];
  assign o_cap_corr_rsp = mem_rsp[CLIENT_CORR];

  ozk_capture_mem u_mem (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (mem_req),
      .o_rsp  (mem_rsp),
      .o_slot (o_slot)
  );

endmodule
