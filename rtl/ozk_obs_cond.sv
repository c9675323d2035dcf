module ozk_obs_cond
  import ozk_pkg::*;
  import ozk_farrow_pkg::*;
#(
    parameter int PROBE_LANES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_cond_start,
    input cap_mem_e i_cond_play_buffer,
    input logic [3:0] i_cond_log2_n,
    input cap_mode_e i_cond_mode,
    input logic [2:0] i_cond_log2_l,
    input logic [ALIGN_DELAY_W-1:0] i_delay,
    input logic [ALIGN_FRAC_W-1:0] i_frac,
    input logic signed [ALIGN_GAIN_W-1:0] i_gain_i,
    input logic signed [ALIGN_GAIN_W-1:0] i_gain_q,
    input logic i_obs_bank,

    // two more filter lanes at their own fractions, for the delay refinement
    input logic i_probe,
    input logic [PROBE_LANES-1:0][ALIGN_FRAC_W-1:0] i_probe_frac,
    input logic [PROBE_LANES-1:0] i_probe_back,
    output logic signed [PROBE_LANES-1:0][1:0][1:0][ADAPT_W-1:0] o_probe_pair,

    output cap_req_t o_ref_req,
    input  cap_rsp_t i_ref_rsp,
    output cap_req_t o_play_req,
    input  cap_rsp_t i_play_rsp,
    output cap_req_t o_obs_req,
    input  cap_rsp_t i_obs_rsp,

    output cond_stream_t o_cond,
    output logic o_busy
);

  localparam int LANES = 2;
  localparam int WORD_LSB = $clog2(CAP_WORD_SAMPLES);

  // OBS runs LEAD pairs ahead of REF and PLAY to fill the filter window, one
  // more than the window needs so that a probe lane can reach a sample earlier
  localparam int LEAD = 7;
  localparam int PREFILL_WORDS = 2;
  localparam int SCALED_W = 17;
  localparam int SCALE_UP = SCALED_W - ORX_W;
  localparam int ROUND_W = ACC_W + SCALE_UP + 1;
  localparam int HISTORY = 18;
  localparam int WINDOW = FARROW_TAPS + 1;
  localparam int WINDOW_BASE = HISTORY - LANES - 2 * LEAD;
  localparam int LATENCY = 11;
  localparam int GAIN_LATENCY = 4;
  localparam int COUNT_W = CAP_INDEX_W;
  localparam int READER_WORDS_W = 3;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PREP,
    ST_RUN,
    ST_FLUSH
  } state_e;

  state_e state_r;
  logic [3:0] log2_n_r;
  logic [2:0] log2_l_r;
  logic live_r;
  logic [WORD_LSB:0] offset_r;
  logic [PROBE_LANES-1:0] back_r;
  logic [COUNT_W-1:0] pair_r;
  logic [COUNT_W-1:0] pairs;
  logic [LATENCY-1:0] drain_r;
  logic run;
  logic obs_take;
  logic ref_take;
  logic [CAP_INDEX_W-1:0] start_index;
  logic [CAP_ADDR_W-1:0] addr_mask;
  logic [CAP_ADDR_W-1:0] obs_start_addr;
  logic taps_ready;
  logic [PROBE_LANES-1:0] probe_ready;
  logic readers_idle;
  logic [READER_WORDS_W-1:0] ref_words;
  logic [READER_WORDS_W-1:0] play_words;
  logic [READER_WORDS_W-1:0] obs_words;
  logic ref_idle;
  logic play_idle;
  logic obs_idle;

  // first OBS sample of the window, taken modulo N
  assign addr_mask = CAP_ADDR_W'((1 << (i_cond_log2_n - 4'(3))) - 1);
  assign start_index = (i_cond_mode == CAP_MODE_AVERAGED ? CAP_INDEX_W'(i_delay) : '0)
      + CAP_INDEX_W'(FARROW_FIRST_OFFSET) - CAP_INDEX_W'(i_probe);
  assign obs_start_addr = start_index[CAP_INDEX_W-1:WORD_LSB];

  assign pairs = COUNT_W'(1 << (log2_n_r - 4'd1));
  assign run = state_r == ST_RUN;
  assign obs_take = run;
  assign ref_take = run && pair_r >= COUNT_W'(LEAD);
  assign readers_idle = ref_idle && play_idle && obs_idle;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      pair_r  <= '0;
      drain_r <= '0;
    end else begin
      drain_r <= {drain_r[LATENCY-2:0], run};
      case (state_r)
        ST_IDLE: begin
          if (i_cond_start) begin
            state_r <= ST_PREP;
          end
        end
        ST_PREP: begin
          pair_r <= '0;
          if (taps_ready && probe_ready == '1 && ref_words >= READER_WORDS_W'(PREFILL_WORDS)
              && play_words >= READER_WORDS_W'(PREFILL_WORDS)
              && obs_words >= READER_WORDS_W'(PREFILL_WORDS)) begin
            state_r <= ST_RUN;
          end
        end
        ST_RUN: begin
          pair_r <= pair_r + COUNT_W'(1);
          if (pair_r == pairs + COUNT_W'(LEAD - 1)) begin
            state_r <= ST_FLUSH;
          end
        end
        default: begin
          if (drain_r == '0 && readers_idle) begin
            state_r <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_cond_start) begin
      log2_n_r <= i_cond_log2_n;
      log2_l_r <= i_cond_log2_l;
      live_r   <= i_cond_mode == CAP_MODE_LIVE;
      offset_r <= (WORD_LSB + 1)'(start_index[WORD_LSB-1:0]) + (WORD_LSB + 1)'(i_probe);
      back_r   <= i_probe ? i_probe_back : '0;
    end
  end

  assign o_busy = state_r != ST_IDLE;

  // word readers
  logic [4*SAMPLE_W-1:0] ref_raw;
  logic [4*ADAPT_W-1:0] play_raw;
  logic [4*ACC_W-1:0] obs_raw;

  ozk_obs_reader #(
      .SAMPLE_BITS(SAMPLE_W)
  ) u_ref_reader (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (state_r == ST_IDLE && i_cond_start),
      .i_run      (state_r == ST_PREP || run),
      .i_mem      (CAP_MEM_REF),
      .i_addr     ('0),
      .i_addr_mask(addr_mask),
      .o_req      (o_ref_req),
      .i_rsp      (i_ref_rsp),
      .i_take     (ref_take),
      .o_pair     (ref_raw),
      .o_words    (ref_words),
      .o_idle     (ref_idle)
  );

  ozk_obs_reader #(
      .SAMPLE_BITS(ADAPT_W)
  ) u_play_reader (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (state_r == ST_IDLE && i_cond_start),
      .i_run      (state_r == ST_PREP || run),
      .i_mem      (i_cond_play_buffer),
      .i_addr     ('0),
      .i_addr_mask(addr_mask),
      .o_req      (o_play_req),
      .i_rsp      (i_play_rsp),
      .i_take     (ref_take),
      .o_pair     (play_raw),
      .o_words    (play_words),
      .o_idle     (play_idle)
  );

  ozk_obs_reader #(
      .SAMPLE_BITS(ACC_W)
  ) u_obs_reader (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (state_r == ST_IDLE && i_cond_start),
      .i_run      (state_r == ST_PREP || run),
      .i_mem      (i_obs_bank ? CAP_MEM_OBS1 : CAP_MEM_OBS0),
      .i_addr     (obs_start_addr),
      .i_addr_mask(addr_mask),
      .o_req      (o_obs_req),
      .i_rsp      (i_obs_rsp),
      .i_take     (obs_take),
      .o_pair     (obs_raw),
      .o_words    (obs_words),
      .o_idle     (obs_idle)
  );

  // 1/L removed by a rounded shift, leaving three bits below the ORx LSB
  logic signed [ROUND_W-1:0] rounding_r[LANES*2];
  logic signed [ROUND_W-1:0] half;
  logic signed [HISTORY-1:0][1:0][SCALED_W-1:0] history_r;

  assign half = log2_l_r == '0 ? '0 : ROUND_W'(1) <<< (log2_l_r - 3'd1);

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < LANES * 2; part++) begin
      rounding_r[part] <= (ROUND_W'($signed(obs_raw[part*ACC_W+:ACC_W])) <<< SCALE_UP) + half;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int position = 0; position < HISTORY - LANES; position++) begin
      history_r[position] <= history_r[position+LANES];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        history_r[HISTORY-LANES+lane][part] <= SCALED_W'(rounding_r[lane*2+part] >>> log2_l_r);
      end
    end
  end

  // filter windows at the fixed offsets of this stream
  logic signed [FARROW_TAPS:0][1:0][SCALED_W-1:0] window;
  logic signed [PROBE_LANES-1:0][FARROW_TAPS:0][1:0][SCALED_W-1:0] probe_window;
  logic signed [1:0][1:0][ADAPT_W-1:0] aligned;
  logic signed [PROBE_LANES-1:0][1:0][1:0][ADAPT_W-1:0] probe_aligned;

  always_comb begin
    for (int t = 0; t < WINDOW; t++) begin
      window[t] = history_r[WINDOW_BASE+int'(offset_r)+t];
      for (int lane = 0; lane < PROBE_LANES; lane++) begin
        probe_window[lane][t] = history_r[WINDOW_BASE+int'(offset_r)-int'(back_r[lane])+t];
      end
    end
  end

  ozk_farrow #(
      .IN_W (SCALED_W),
      .OUT_W(ADAPT_W)
  ) u_farrow (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (state_r == ST_IDLE && i_cond_start),
      .i_fine  (i_probe),
      .i_frac  (i_frac),
      .o_ready (taps_ready),
      .i_window(window),
      .o_pair  (aligned)
  );

  for (genvar lane = 0; lane < PROBE_LANES; lane++) begin : g_probe
    logic signed [GAIN_LATENCY-1:0][1:0][1:0][ADAPT_W-1:0] delay_r;

    ozk_farrow #(
        .IN_W (SCALED_W),
        .OUT_W(ADAPT_W)
    ) u_probe_farrow (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_load  (state_r == ST_IDLE && i_cond_start),
        .i_fine  (i_probe),
        .i_frac  (i_probe_frac[lane]),
        .o_ready (probe_ready[lane]),
        .i_window(probe_window[lane]),
        .o_pair  (probe_aligned[lane])
    );

    // a probe lane runs at unit gain, so only the delay of the gain stage is matched
    always_ff @(posedge i_clk) begin
      delay_r[0] <= probe_aligned[lane];
      for (int stage = 1; stage < GAIN_LATENCY; stage++) begin
        delay_r[stage] <= delay_r[stage-1];
      end
    end

    assign o_probe_pair[lane] = delay_r[GAIN_LATENCY-1];
  end

  ozk_obs_gain u_gain (
      .i_clk   (i_clk),
      .i_load  (state_r == ST_IDLE && i_cond_start),
      .i_gain_i(i_gain_i),
      .i_gain_q(i_gain_q),
      .i_pair  (aligned),
      .o_pair  (o_cond.obs_pair)
  );

  // REF and PLAY wait for the observation path
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [1:0] use_sample;
    logic [CAP_INDEX_W-1:0] index;
    adapt_pair_t ref_pair;
    adapt_pair_t play_pair;
  } side_t;

  side_t side;
  side_t side_r[LATENCY];
  logic [COUNT_W-1:0] out_pair;

  assign out_pair = pair_r - COUNT_W'(LEAD);

  always_comb begin
    side = '0;
    side.valid = ref_take;
    side.first = out_pair == '0;
    side.last = out_pair == pairs - COUNT_W'(1);
    side.index = out_pair << 1;
    // a live capture has no samples beyond its ends for the filter window
    side.use_sample = 2'b11;
    if (live_r && (out_pair == '0 || out_pair >= pairs - COUNT_W'(2))) begin
      side.use_sample[1] = 1'b0;
    end
    if (live_r && (out_pair == '0 || out_pair == pairs - COUNT_W'(1))) begin
      side.use_sample[0] = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      side.ref_pair[lane].i = ADAPT_W'($signed(ref_raw[lane*2*SAMPLE_W+SAMPLE_W+:SAMPLE_W])) <<< 1;
      side.ref_pair[lane].q = ADAPT_W'($signed(ref_raw[lane*2*SAMPLE_W+:SAMPLE_W])) <<< 1;
    end
    side.play_pair = play_raw;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        side_r[stage].valid <= 1'b0;
      end
    end else begin
      side_r[0].valid <= side.valid;
      for (int stage = 1; stage < LATENCY; stage++) begin
        side_r[stage].valid <= side_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0].first <= side.first;
    side_r[0].last <= side.last;
    side_r[0].use_sample <= side.use_sample;
    side_r[0].index <= side.index;
    side_r[0].ref_pair <= side.ref_pair;
    side_r[0].play_pair <= side.play_pair;
    for (int stage = 1; stage < LATENCY; stage++) begin
      side_r[stage].first <= side_r[stage-1].first;
      side_r[stage].last <= side_r[stage-1].last;
      side_r[stage].use_sample <= side_r[stage-1].use_sample;
      side_r[stage].index <= side_r[stage-1].index;
      side_r[stage].ref_pair <= side_r[stage-1].ref_pair;
      side_r[stage].play_pair <= side_r[stage-1].play_pair;
    end
  end

  assign o_cond.valid = side_r[LATENCY-1].valid;
  assign o_cond.first = side_r[LATENCY-1].first;
  assign o_cond.last = side_r[LATENCY-1].last;
  assign o_cond.use_sample = side_r[LATENCY-1].use_sample;
  assign o_cond.index = side_r[LATENCY-1].index;
  assign o_cond.ref_pair = side_r[LATENCY-1].ref_pair;
  assign o_cond.play_pair = side_r[LATENCY-1].play_pair;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cond_start |-> state_r == ST_IDLE);

  a_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cond_start |-> i_cond_log2_n >= 4'(MIN_LOG2_N) && i_cond_log2_n <= 4'(MAX_LOG2_N)
      && i_cond_log2_l <= 3'(MAX_LOG2_L));

  a_buffers_kept_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run |-> obs_words != '0 && (!ref_take || ref_words != '0 && play_words != '0));
`endif

endmodule
