module ozk_obs_capture_formal
  import ozk_pkg::*;
#(
    parameter int SETTLE_W   = 4,
    parameter int WATCHDOG_W = 32
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic        [      SETTLE_W-1:0] i_settle,
    input logic        [    WATCHDOG_W-1:0] i_watchdog,
    input logic        [REJECT_COUNT_W-1:0] i_reject_limit,
    input logic                             i_start,
    input logic                             i_abort,
    input cap_mode_e                        i_mode,
    input logic        [               3:0] i_log2_n,
    input logic        [               2:0] i_log2_l,
    input logic                             i_use_strobe,
    input logic        [ ALIGN_DELAY_W-1:0] i_delay,
    input orx_stream_t                      i_orx,
    input logic                             i_steer_ready,
    input tap_stream_t                      i_tap,
    input logic        [   CAP_INDEX_W-1:0] i_play_index,
    input logic                             i_play_valid,
    input logic                             i_play_new,
    input logic        [REJECT_REASONS-1:0] i_rep_reject,
    input cap_rsp_t                         i_rd_rsp,
    input logic                             i_wr_gnt
);

  localparam int AGE_W = WATCHDOG_W + 2;

  orx_stream_t rep;
  logic [CAP_INDEX_W-1:0] rep_index;
  logic rep_first;
  logic rep_last;
  logic rep_decide;
  logic word_valid;
  logic word_summed;
  logic [CAP_WORD_SAMPLES*2*ORX_W-1:0] orx_word;
  logic [OBS_WORD_W-1:0] sum_word;
  cap_req_t rd_req;
  cap_req_t wr_req;
  logic busy;
  logic done;
  logic fail;
  err_e err;
  reject_e reason;
  logic [REJECT_REASONS-1:0][REJECT_COUNT_W-1:0] reject_count;
  logic obs_bank;

  ozk_obs_capture #(
      .CHAINS    (1),
      .SETTLE_W  (SETTLE_W),
      .WATCHDOG_W(WATCHDOG_W)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_settle      (i_settle),
      .i_watchdog    (i_watchdog),
      .i_reject_limit(i_reject_limit),
      .i_start       (i_start),
      .i_abort       (i_abort),
      .i_mode        (i_mode),
      .i_log2_n      (i_log2_n),
      .i_log2_l      (i_log2_l),
      .i_chain       ('0),
      .i_use_strobe  (i_use_strobe),
      .i_delay       (i_delay),
      .i_orx         (i_orx),
      .i_steer_ready (i_steer_ready),
      .i_tap         (i_tap),
      .i_play_index  (i_play_index),
      .i_play_valid  (i_play_valid),
      .i_play_new    (i_play_new),
      .o_rep         (rep),
      .o_rep_index   (rep_index),
      .o_rep_first   (rep_first),
      .o_rep_last    (rep_last),
      .o_rep_decide  (rep_decide),
      .i_rep_reject  (i_rep_reject),
      .o_word_valid  (word_valid),
      .o_word_summed (word_summed),
      .o_orx_word    (orx_word),
      .o_sum_word    (sum_word),
      .o_rd_req      (rd_req),
      .i_rd_rsp      (i_rd_rsp),
      .o_wr_req      (wr_req),
      .i_wr_gnt      (i_wr_gnt),
      .o_busy        (busy),
      .o_done        (done),
      .o_fail        (fail),
      .o_err         (err),
      .o_reason      (reason),
      .o_reject_count(reject_count),
      .o_obs_bank    (obs_bank)
  );

  // open capture, from the start clock to its done, fail or abort
  logic start_taken;
  logic abort_taken;
  logic open_r;
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] bound_r;

  assign start_taken = i_start && !busy;
  assign abort_taken = i_abort && open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      age_r  <= '0;
    end else if (start_taken) begin
      open_r  <= 1'b1;
      age_r   <= AGE_W'(1);
      bound_r <= AGE_W'(i_watchdog) + AGE_W'(2);
    end else if (done || fail || abort_taken) begin
      open_r <= 1'b0;
    end else if (open_r) begin
      age_r <= age_r + AGE_W'(1);
    end
  end

  logic ended;
  logic within_bound;
  logic one_outcome;

  assign ended = done || fail;
  assign within_bound = !open_r || age_r < bound_r || ended;
  assign one_outcome = !(done && fail);

  // verilog_format: off
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_done_or_fail_in_bound : assert (within_bound);
    end
  end

  // induction lemmas on the controller state, whose enum is local to the module
  localparam logic [2:0] DRAIN_STATE = 3'd4;

  logic active;

  assign active = busy && u_dut.state_r != DRAIN_STATE;

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_state_lemma : assert (u_dut.state_r <= DRAIN_STATE);
      a_open_lemma : assert (!active || open_r);
      a_age_lemma : assert (!active || AGE_W'(u_dut.clocks_r) + AGE_W'(1) == age_r);
      a_watchdog_lemma : assert (!active || u_dut.clocks_r <= u_dut.watchdog_r);
      a_bound_lemma : assert (!open_r || bound_r == AGE_W'(u_dut.watchdog_r) + AGE_W'(2));
      a_closed_lemma : assert (!open_r || active || ended);
    end
  end
`ifdef ONE_OUTCOME
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_one_outcome : assert (one_outcome);
    end
  end
`endif
`else
  a_done_or_fail_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r && age_r >= bound_r |-> done || fail);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(done && fail));
`endif
  // verilog_format: on

endmodule
