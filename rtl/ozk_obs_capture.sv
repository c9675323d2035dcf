module ozk_obs_capture
  import ozk_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS,
    parameter int SETTLE_W = 16,
    parameter int WATCHDOG_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SETTLE_W-1:0] i_settle,
    input logic [WATCHDOG_W-1:0] i_watchdog,
    input logic [REJECT_COUNT_W-1:0] i_reject_limit,

    input logic i_start,
    input logic i_abort,
    input cap_mode_e i_mode,
    input logic [3:0] i_log2_n,
    input logic [2:0] i_log2_l,
    input logic [CHAIN_W-1:0] i_chain,
    input logic i_use_strobe,
    input logic [ALIGN_DELAY_W-1:0] i_delay,

    input orx_stream_t i_orx,
    input logic i_steer_ready,
    input tap_stream_t [CHAINS-1:0] i_tap,
    input logic [CAP_INDEX_W-1:0] i_play_index,
    input logic i_play_valid,
    input logic i_play_new,

    output orx_stream_t o_rep,
    output logic [CAP_INDEX_W-1:0] o_rep_index,
    output logic o_rep_first,
    output logic o_rep_last,
    output logic o_rep_decide,
    input logic [REJECT_REASONS-1:0] i_rep_reject,

    output logic o_word_valid,
    output logic o_word_summed,
    output logic [CAP_WORD_SAMPLES*2*ORX_W-1:0] o_orx_word,
    output logic [OBS_WORD_W-1:0] o_sum_word,

    output cap_req_t o_rd_req,
    input  cap_rsp_t i_rd_rsp,
    output cap_req_t o_wr_req,
    input  logic     i_wr_gnt,

    output logic o_busy,
    output logic o_done,
    output logic o_fail,
    output err_e o_err,
    output reject_e o_reason,
    output logic [REJECT_REASONS-1:0][REJECT_COUNT_W-1:0] o_reject_count,
    output logic o_obs_bank
);

  localparam int PAIR_STEP = 2;
  localparam int WORD_LSB = $clog2(CAP_WORD_SAMPLES);
  localparam int LAST_POSITION = CAP_WORD_SAMPLES / 2 - 1;
  localparam int GAP_CLOCKS = CAP_GAP_WORDS * CAP_SLOTS;
  localparam int TAIL_W = 5;
  localparam int ADD_DELAY = 3;
  localparam int ORX_WORD_W = CAP_WORD_SAMPLES * 2 * ORX_W;
  localparam int WAIT_W = ALIGN_DELAY_W;
  localparam int TOTAL_W = REJECT_COUNT_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ARM,
    ST_RUN,
    ST_TAIL,
    ST_DRAIN
  } state_e;

  state_e state_r;
  cap_mode_e mode_r;
  logic [3:0] log2_n_r;
  logic [2:0] log2_l_r;
  logic [CHAIN_W-1:0] chain_r;
  logic use_strobe_r;
  logic delay_odd_r;
  logic [WAIT_W-1:0] orx_wait_init_r;
  logic [SETTLE_W-1:0] settle_r;
  logic [WATCHDOG_W-1:0] watchdog_r;
  logic [REJECT_COUNT_W-1:0] reject_limit_r;

  // input stage
  orx_stream_t orx_r;
  orx_iq_t orx_lane1_r;
  logic orx_lane1_valid_r;
  logic orx_lane1_over_r;
  tap_stream_t tap_r;
  logic [CAP_INDEX_W-1:0] play_index_r;
  logic play_valid_r;
  logic play_new_r;
  logic steer_ready_r;
  orx_stream_t orx_aligned;
  logic [CHAIN_W-1:0] tap_chain;

  // The tap is taken from the new chain on the start clock, because the pair
  // loaded then can already be the first of the stream.
  assign tap_chain = state_r == ST_IDLE && i_start ? i_chain : chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orx_r.valid <= 1'b0;
      tap_r.valid <= 1'b0;
      play_valid_r <= 1'b0;
      play_new_r <= 1'b0;
      steer_ready_r <= 1'b0;
      orx_lane1_valid_r <= 1'b0;
    end else begin
      steer_ready_r <= i_steer_ready;
      orx_r.valid <= i_orx.valid && i_steer_ready;
      orx_lane1_valid_r <= orx_r.valid;
      tap_r.valid <= i_tap[tap_chain].valid;
      play_valid_r <= i_play_valid;
      play_new_r <= i_play_new;
    end
  end

  always_ff @(posedge i_clk) begin
    orx_r.over <= i_orx.over;
    orx_r.pair <= i_orx.pair;
    tap_r.slot <= i_tap[tap_chain].slot;
    tap_r.pair <= i_tap[tap_chain].pair;
    play_index_r <= i_play_index;
    orx_lane1_r <= orx_r.pair[1];
    orx_lane1_over_r <= orx_r.over[1];
  end

  // odd live delay: lane 1 of the previous pair becomes lane 0
  always_comb begin
    orx_aligned = orx_r;
    if (mode_r == CAP_MODE_LIVE && delay_odd_r) begin
      orx_aligned.pair[0] = orx_lane1_r;
      orx_aligned.pair[1] = orx_r.pair[0];
      orx_aligned.over = {orx_r.over[0], orx_lane1_over_r};
      orx_aligned.valid = orx_r.valid && orx_lane1_valid_r;
    end
  end

  // clocks from the pair that started the playback signal to the pair in the input stage
  logic [SETTLE_W-1:0] play_age_r;
  logic [SETTLE_W-1:0] play_age;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      play_age_r <= '0;
    end else if (play_new_r) begin
      play_age_r <= SETTLE_W'(1);
    end else if (play_age_r != '1) begin
      play_age_r <= play_age_r + SETTLE_W'(1);
    end
  end

  assign play_age = play_new_r ? '0 : play_age_r;

  // streams and their indices
  logic [CAP_INDEX_W-1:0] index_mask;
  logic [CAP_INDEX_W-1:0] last_index;
  logic x_active_r;
  logic [CAP_INDEX_W-1:0] x_index_r;
  logic y_active_r;
  logic [CAP_INDEX_W-1:0] y_index_r;
  logic [CAP_INDEX_W-1:0] y_count_r;
  logic [WAIT_W-1:0] orx_wait_r;
  logic x_last;
  logic y_last;
  logic start_shot;
  logic start_rep;
  logic y_start;
  logic [TAIL_W-1:0] tail_r;
  logic decide;
  logic [REJECT_REASONS-1:0] flags_r;
  logic [REJECT_REASONS-1:0] reasons;
  reject_e first_reason;
  logic [MAX_LOG2_L:0] accepted_r;
  logic [MAX_LOG2_L:0] accepted_next;
  logic zero_sum_r;
  logic bank_r;
  logic [TOTAL_W-1:0] total_rejects_r;
  logic [REJECT_REASONS-1:0][REJECT_COUNT_W-1:0] reject_count_r;
  logic [WATCHDOG_W-1:0] clocks_r;
  logic watchdog_hit;
  logic completing;
  logic fail_window;
  logic failing;
  logic rejects_over;
  logic writes_idle;
  logic reading;

  assign index_mask = CAP_INDEX_W'((1 << log2_n_r) - 1);
  assign last_index = index_mask - CAP_INDEX_W'(1);
  assign x_last = x_active_r && x_index_r == last_index;
  assign y_last = y_active_r && y_count_r == last_index;
  assign decide = state_r == ST_TAIL && tail_r == TAIL_W'(CAP_DECIDE_DELAY);

  always_comb begin
    start_shot = 1'b0;
    start_rep  = 1'b0;
    if (state_r == ST_ARM) begin
      case (mode_r)
        CAP_MODE_AVERAGED:
        start_rep = play_valid_r && play_index_r[WORD_LSB-1:0] == '0 && play_age >= settle_r && steer_ready_r;
        CAP_MODE_LIVE: start_shot = tap_r.valid && (tap_r.slot || !use_strobe_r) && steer_ready_r;
        default: start_shot = tap_r.valid && (tap_r.slot || !use_strobe_r);
      endcase
    end
  end

  // the live ORx stream follows the x stream by half the loop delay, in pairs
  assign y_start = start_rep || mode_r == CAP_MODE_LIVE
      && (start_shot && orx_wait_init_r == '0 || orx_wait_r == WAIT_W'(1));

  // Stop both streams on a fail, as on an abort, and drop a half-packed word,
  // because it would otherwise complete and be written after o_busy has fallen.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ST_IDLE || i_abort || failing) begin
      x_active_r <= 1'b0;
      y_active_r <= 1'b0;
      orx_wait_r <= '0;
    end else begin
      if (start_shot) begin
        x_active_r <= 1'b1;
      end else if (x_last) begin
        x_active_r <= 1'b0;
      end
      if (y_start) begin
        y_active_r <= 1'b1;
      end else if (y_last) begin
        y_active_r <= 1'b0;
      end
      if (start_shot && mode_r == CAP_MODE_LIVE) begin
        orx_wait_r <= orx_wait_init_r;
      end else if (orx_wait_r != '0) begin
        orx_wait_r <= orx_wait_r - WAIT_W'(1);
      end
    end
  end

  // the pair in the input stage on a start clock is the first of its stream
  logic x_now;
  logic y_now;
  logic [CAP_INDEX_W-1:0] x_index_now;
  logic [CAP_INDEX_W-1:0] y_index_now;

  assign x_now = start_shot || x_active_r;
  assign x_index_now = start_shot ? '0 : x_index_r;
  assign y_now = y_start || y_active_r;
  assign y_index_now = start_rep ? play_index_r & index_mask : (y_start ? '0 : y_index_r);

  always_ff @(posedge i_clk) begin
    x_index_r <= (x_index_now + CAP_INDEX_W'(PAIR_STEP)) & index_mask;
    y_index_r <= (y_index_now + CAP_INDEX_W'(PAIR_STEP)) & index_mask;
    if (y_start) begin
      y_count_r <= CAP_INDEX_W'(PAIR_STEP);
    end else begin
      y_count_r <= y_count_r + CAP_INDEX_W'(PAIR_STEP);
    end
  end

  // repetition checks inside the unit
  logic [REJECT_REASONS-1:0] pair_flags;

  always_comb begin
    pair_flags = '0;
    if (y_now && |orx_aligned.over) begin
      pair_flags[REJECT_OVERRANGE] = 1'b1;
    end
    if (y_now && !orx_aligned.valid) begin
      pair_flags[REJECT_GAP] = 1'b1;
    end
    if (y_now && mode_r == CAP_MODE_AVERAGED
        && (!play_valid_r || play_new_r && !start_rep
            || (play_index_r & index_mask) != y_index_now)) begin
      pair_flags[REJECT_GAP] = 1'b1;
    end
    if (x_now && mode_r == CAP_MODE_LIVE && !tap_r.valid) begin
      pair_flags[REJECT_GAP] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '0;
    end else if (start_rep || start_shot) begin
      flags_r <= pair_flags;
    end else begin
      flags_r <= flags_r | pair_flags;
    end
  end

  assign reasons = flags_r | i_rep_reject;

  // a rejected repetition is counted once, under its lowest reason code
  always_comb begin
    first_reason = REJECT_OVERRANGE;
    for (int reason = REJECT_REASONS - 1; reason >= 0; reason--) begin
      if (reasons[reason]) begin
        first_reason = reject_e'(reason);
      end
    end
  end

  // x words, REF in reference and live captures
  logic [REF_WORD_W-1:0] x_word;
  logic x_word_valid;
  logic [CAP_ADDR_W-1:0] x_addr_r;

  ozk_word_pack #(
      .SAMPLE_BITS(SAMPLE_W)
  ) u_x_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (x_now),
      .i_position  (x_index_now[WORD_LSB-1:1]),
      .i_pair      (tap_r.valid ? tap_r.pair : '0),
      .o_word      (x_word),
      .o_word_valid(x_word_valid)
  );

  always_ff @(posedge i_clk) begin
    if (x_now && x_index_now[WORD_LSB-1:1] == 2'(LAST_POSITION)) begin
      x_addr_r <= x_index_now[CAP_INDEX_W-1:WORD_LSB];
    end
  end

  // y words, ORx pairs into OBS
  logic [ORX_WORD_W-1:0] y_word;
  logic y_word_valid;
  logic [CAP_ADDR_W-1:0] y_addr_r;
  logic [ADD_DELAY-1:0] add_pipe_r;
  logic [CAP_ADDR_W-1:0] add_addr_r[ADD_DELAY];
  logic [OBS_WORD_W-1:0] sum_r;
  logic [OBS_WORD_W-1:0] new_sum;

  ozk_word_pack #(
      .SAMPLE_BITS(ORX_W)
  ) u_y_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (y_now),
      .i_position  (y_index_now[WORD_LSB-1:1]),
      .i_pair      (orx_aligned.pair),
      .o_word      (y_word),
      .o_word_valid(y_word_valid)
  );

  always_ff @(posedge i_clk) begin
    if (y_now && y_index_now[WORD_LSB-1:1] == 2'(LAST_POSITION)) begin
      y_addr_r <= y_index_now[CAP_INDEX_W-1:WORD_LSB];
    end
  end

  // committed sum read, issued with the first pair of each word
  logic read_issue;
  logic ref_live_issue;
  logic rd_req_r;
  logic rd_we_r;
  cap_mem_e rd_mem_r;
  logic [CAP_ADDR_W-1:0] rd_addr_r;
  logic [REF_WORD_W-1:0] rd_wdata_r;

  assign reading = mode_r == CAP_MODE_AVERAGED && !zero_sum_r;
  assign read_issue = y_now && y_index_now[WORD_LSB-1:0] == '0 && reading;
  assign ref_live_issue = mode_r == CAP_MODE_LIVE && x_word_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_r <= 1'b0;
    end else if (read_issue || ref_live_issue) begin
      rd_req_r <= 1'b1;
    end else if (i_rd_rsp.gnt) begin
      rd_req_r <= 1'b0;
    end
  end

  // in live captures the read port carries the REF write
  always_ff @(posedge i_clk) begin
    if (read_issue) begin
      rd_we_r   <= 1'b0;
      rd_mem_r  <= bank_r ? CAP_MEM_OBS1 : CAP_MEM_OBS0;
      rd_addr_r <= y_index_now[CAP_INDEX_W-1:WORD_LSB];
    end else if (ref_live_issue) begin
      rd_we_r <= 1'b1;
      rd_mem_r <= CAP_MEM_REF;
      rd_addr_r <= x_addr_r;
      rd_wdata_r <= x_word;
    end
  end

  assign o_rd_req.req = rd_req_r;
  assign o_rd_req.we = rd_we_r;
  assign o_rd_req.mem = rd_mem_r;
  assign o_rd_req.addr = rd_addr_r;
  assign o_rd_req.wdata = OBS_WORD_W'(rd_wdata_r);

  always_ff @(posedge i_clk) begin
    if (i_rd_rsp.rvalid) begin
      sum_r <= i_rd_rsp.rdata;
    end
  end

  // add, late enough for the slowest read return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_pipe_r <= '0;
    end else begin
      add_pipe_r <= {add_pipe_r[ADD_DELAY-2:0], y_word_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    add_addr_r[0] <= y_addr_r;
    for (int stage = 1; stage < ADD_DELAY; stage++) begin
      add_addr_r[stage] <= add_addr_r[stage-1];
    end
  end

  always_comb begin
    for (int s = 0; s < CAP_WORD_SAMPLES * 2; s++) begin
      new_sum[s*ACC_W+:ACC_W] = ACC_W'($signed(y_word[s*ORX_W+:ORX_W]));
      if (reading) begin
        new_sum[s*ACC_W+:ACC_W] = new_sum[s*ACC_W+:ACC_W] + sum_r[s*ACC_W+:ACC_W];
      end
    end
  end

  // capture write port: REF in reference captures, OBS otherwise
  logic ref_issue;
  logic wr_req_r;
  cap_mem_e wr_mem_r;
  logic [CAP_ADDR_W-1:0] wr_addr_r;
  logic [OBS_WORD_W-1:0] wr_wdata_r;

  assign ref_issue = mode_r == CAP_MODE_REFERENCE && x_word_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_r <= 1'b0;
    end else if (ref_issue || add_pipe_r[ADD_DELAY-1]) begin
      wr_req_r <= 1'b1;
    end else if (i_wr_gnt) begin
      wr_req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ref_issue) begin
      wr_mem_r   <= CAP_MEM_REF;
      wr_addr_r  <= x_addr_r;
      wr_wdata_r <= OBS_WORD_W'(x_word);
    end else if (add_pipe_r[ADD_DELAY-1]) begin
      wr_mem_r   <= bank_r ? CAP_MEM_OBS0 : CAP_MEM_OBS1;
      wr_addr_r  <= add_addr_r[ADD_DELAY-1];
      wr_wdata_r <= new_sum;
    end
  end

  assign o_wr_req.req = wr_req_r;
  assign o_wr_req.we = 1'b1;
  assign o_wr_req.mem = wr_mem_r;
  assign o_wr_req.addr = wr_addr_r;
  assign o_wr_req.wdata = wr_wdata_r;

  assign writes_idle = !wr_req_r && !rd_req_r && add_pipe_r == '0 && !x_word_valid && !y_word_valid;

  // control
  assign watchdog_hit = clocks_r == watchdog_r;
  assign rejects_over = total_rejects_r > TOTAL_W'(reject_limit_r);
  assign accepted_next = accepted_r + 1'b1;

  // a capture that completes on the clock its watchdog or reject limit trips ends done
  assign completing = state_r == ST_TAIL && (mode_r == CAP_MODE_REFERENCE ? writes_idle :
      decide && reasons == '0 &&
      (accepted_next == (MAX_LOG2_L + 1)'(1 << log2_l_r) || mode_r == CAP_MODE_LIVE));

  assign fail_window = state_r != ST_IDLE && state_r != ST_DRAIN && !completing;
  assign failing = fail_window && (rejects_over || watchdog_hit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      mode_r <= CAP_MODE_REFERENCE;
      bank_r <= 1'b0;
      zero_sum_r <= 1'b1;
      accepted_r <= '0;
      total_rejects_r <= '0;
      reject_count_r <= '0;
      tail_r <= '0;
      clocks_r <= '0;
      o_done <= 1'b0;
      o_fail <= 1'b0;
      o_err <= ERR_NONE;
    end else begin
      o_done   <= 1'b0;
      o_fail   <= 1'b0;
      clocks_r <= clocks_r + 1'b1;

      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_ARM;
            mode_r <= i_mode;
            zero_sum_r <= 1'b1;
            accepted_r <= '0;
            total_rejects_r <= '0;
            reject_count_r <= '0;
            clocks_r <= '0;
            o_err <= ERR_NONE;
          end
        end

        ST_ARM: begin
          if (start_shot || start_rep) begin
            state_r <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (mode_r == CAP_MODE_REFERENCE ? x_last : y_last) begin
            state_r <= ST_TAIL;
            tail_r  <= TAIL_W'(1);
          end
        end

        ST_TAIL: begin
          tail_r <= tail_r + TAIL_W'(1);
          if (mode_r == CAP_MODE_REFERENCE) begin
            if (completing) begin
              state_r <= ST_IDLE;
              o_done  <= 1'b1;
            end
          end else begin
            if (decide && reasons == '0) begin
              bank_r <= !bank_r;
              zero_sum_r <= 1'b0;
              accepted_r <= accepted_next;
              if (completing) begin
                state_r <= ST_DRAIN;
                o_done  <= 1'b1;
              end
            end else if (decide) begin
              total_rejects_r <= total_rejects_r + TOTAL_W'(1);
              if (reject_count_r[first_reason] != '1) begin
                reject_count_r[first_reason] <= reject_count_r[first_reason] + 1'b1;
              end
            end
            if (tail_r == TAIL_W'(GAP_CLOCKS)) begin
              state_r <= ST_ARM;
            end
          end
        end

        default: begin
          if (writes_idle) begin
            state_r <= ST_IDLE;
          end
        end
      endcase

      if (fail_window) begin
        if (rejects_over) begin
          state_r <= ST_DRAIN;
          o_fail  <= 1'b1;
          o_err   <= ERR_CAP_REJECTS;
        end else if (watchdog_hit) begin
          state_r <= ST_DRAIN;
          o_fail  <= 1'b1;
          o_err   <= ERR_CAP_WATCHDOG;
        end else if (i_abort) begin
          state_r <= ST_DRAIN;
        end
      end
    end
  end

  // latched at start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= '0;
    end else if (state_r == ST_IDLE && i_start) begin
      chain_r <= i_chain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      log2_n_r <= i_log2_n;
      log2_l_r <= i_log2_l;
      use_strobe_r <= i_use_strobe;
      delay_odd_r <= i_delay[0];
      orx_wait_init_r <= (i_delay + 1'b1) >> 1;
      settle_r <= i_settle;
      watchdog_r <= i_watchdog;
      reject_limit_r <= i_reject_limit;
    end
  end

  // commonest reason, lowest code on a tie
  always_comb begin
    o_reason = REJECT_OVERRANGE;
    for (int reason = REJECT_REASONS - 1; reason >= 0; reason--) begin
      if (reject_count_r[reason] >= reject_count_r[o_reason]) begin
        o_reason = reject_e'(reason);
      end
    end
  end

  assign o_busy = state_r != ST_IDLE;
  assign o_reject_count = reject_count_r;
  assign o_obs_bank = bank_r;

  assign o_rep.valid = y_now;
  assign o_rep.over = orx_aligned.over;
  assign o_rep.pair = orx_aligned.pair;
  assign o_rep_index = y_index_now;
  assign o_rep_first = y_start;
  assign o_rep_last = y_last;
  assign o_rep_decide = decide;

  // a word of ORx and its committed sum on the clock of the add
  assign o_word_valid = add_pipe_r[ADD_DELAY-1];
  assign o_word_summed = reading;
  assign o_orx_word = y_word;
  assign o_sum_word = sum_r;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_log2_n >= 4'(MIN_LOG2_N) && i_log2_n <= 4'(MAX_LOG2_N) && i_log2_l <= 3'(MAX_LOG2_L));

  // a new word must never overrun a write still waiting for its slot
  a_write_not_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_req_r && !i_wr_gnt |-> !(add_pipe_r[ADD_DELAY-1] || ref_issue));

  // a capture may start on the first clock o_busy is low
  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_IDLE |-> !x_active_r && !y_active_r && writes_idle);

  a_read_not_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_req_r && !i_rd_rsp.gnt |-> !(read_issue || ref_live_issue));

  a_decide_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> writes_idle);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_fail));

  a_watchdog_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && state_r != ST_DRAIN |-> clocks_r <= watchdog_r);
`endif

endmodule
