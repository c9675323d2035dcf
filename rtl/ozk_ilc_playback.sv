module ozk_ilc_playback
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input cap_mem_e i_source,
    input logic [3:0] i_log2_n,
    input logic i_stop,
    input logic i_abort,
    input logic i_switch,
    input cap_mem_e i_switch_buffer,

    output cap_req_t o_req,
    input  cap_rsp_t i_rsp,

    output play_stream_t o_play,
    output logic [CAP_INDEX_W-1:0] o_index,
    output logic o_new,
    output logic o_active,
    output cap_mem_e o_buffer
);

  localparam int FIFO_WORDS = 4;
  localparam int START_WORDS = 2;
  localparam int PAIRS = CAP_WORD_SAMPLES / 2;
  localparam int PART_W = $clog2(PAIRS);
  localparam int COUNT_W = $clog2(FIFO_WORDS + 1);
  localparam int WORD_LOG2 = $clog2(CAP_WORD_SAMPLES);
  localparam int REF_PAIR_W = $bits(pair_t);
  localparam int PLAY_PAIR_W = $bits(adapt_pair_t);
  localparam int ROUND_W = ADAPT_W + 1;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (SAMPLE_W - 1));

  typedef struct packed {
    cap_mem_e mem;
    logic first_word;
    logic [CAP_ADDR_W-1:0] addr;
  } word_tag_t;

  typedef struct packed {
    logic valid;
    logic keep;
    word_tag_t tag;
  } flight_t;

  // control
  logic active_r;
  logic clear;
  cap_mem_e source_r;
  logic [CAP_ADDR_W-1:0] addr_mask_r;
  logic [CAP_ADDR_W-1:0] next_addr_r;
  logic new_pending_r;
  logic started_r;

  // held request
  logic req_valid_r;
  logic req_stale_r;
  word_tag_t req_tag_r;

  flight_t [CAP_RD_LATENCY-1:0] flight_r;
  logic [COUNT_W-1:0] flight_count;
  logic [COUNT_W-1:0] stored_count;
  logic [COUNT_W:0] outstanding;
  logic granted;
  logic raise;

  assign clear   = i_start || i_stop || i_abort;
  assign granted = req_valid_r && i_rsp.gnt;

  always_comb begin
    flight_count = '0;
    for (int stage = 0; stage < CAP_RD_LATENCY; stage++) begin
      flight_count += COUNT_W'(flight_r[stage].keep);
    end
  end

  assign outstanding = (COUNT_W + 1)'(stored_count) + (COUNT_W + 1)'(flight_count)
      + (COUNT_W + 1)'(req_valid_r && !req_stale_r);
  assign raise = active_r && !clear && (!req_valid_r || granted) && outstanding < (COUNT_W + 1)'(FIFO_WORDS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      source_r <= CAP_MEM_REF;
      addr_mask_r <= '0;
      next_addr_r <= '0;
      new_pending_r <= 1'b0;
      req_valid_r <= 1'b0;
      req_stale_r <= 1'b0;
      req_tag_r <= '0;
    end else begin
      if (granted) req_valid_r <= 1'b0;
      if (clear && req_valid_r && !granted) req_stale_r <= 1'b1;

      if (raise) begin
        req_valid_r <= 1'b1;
        req_stale_r <= 1'b0;
        req_tag_r.mem <= source_r;
        req_tag_r.first_word <= new_pending_r;
        req_tag_r.addr <= next_addr_r;
        next_addr_r <= (next_addr_r + 1'b1) & addr_mask_r;
        new_pending_r <= 1'b0;
      end

      if (i_switch && active_r && source_r != CAP_MEM_REF && i_switch_buffer != source_r) begin
        source_r <= i_switch_buffer;
        new_pending_r <= 1'b1;
      end

      if (i_abort) begin
        active_r <= 1'b0;
      end else if (i_start) begin
        active_r <= 1'b1;
        source_r <= i_source;
        addr_mask_r <= CAP_ADDR_W'((1 << (i_log2_n - 4'(WORD_LOG2))) - 1);
        next_addr_r <= '0;
        new_pending_r <= 1'b1;
      end else if (i_stop) begin
        active_r <= 1'b0;
      end
    end
  end

  // A request held across a start, stop or abort is still granted, as the
  // memory protocol requires, and its data is marked to be dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r[0] <= flight_t'{
          valid: granted,
          keep: granted && !req_stale_r && !clear,
          tag: req_tag_r
      };
      for (int stage = 1; stage < CAP_RD_LATENCY; stage++) begin
        flight_r[stage] <= flight_r[stage-1];
        if (clear) flight_r[stage].keep <= 1'b0;
      end
    end
  end

  always_comb begin
    o_req = '0;
    o_req.req = req_valid_r;
    o_req.we = 1'b0;
    o_req.mem = req_tag_r.mem;
    o_req.addr = req_tag_r.addr;
  end

  // word buffer
  flight_t arrival;
  logic keep;
  logic head_valid;
  logic [PLAY_WORD_W-1:0] head_word;
  word_tag_t head_tag;
  logic [PART_W-1:0] head_part;

  assign arrival = flight_r[CAP_RD_LATENCY-1];
  assign keep = arrival.keep && active_r && !clear;

  ozk_word_gearbox #(
      .DEPTH (FIFO_WORDS),
      .WORD_W(PLAY_WORD_W),
      .TAG_W ($bits(word_tag_t)),
      .PARTS (PAIRS)
  ) u_gearbox (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_push (keep),
      .i_word (i_rsp.rdata[PLAY_WORD_W-1:0]),
      .i_tag  (arrival.tag),
      .i_next (started_r),
      .o_valid(head_valid),
      .o_word (head_word),
      .o_tag  (head_tag),
      .o_part (head_part),
      .o_count(stored_count)
  );

  // output starts once two words are buffered and then never waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) started_r <= 1'b0;
    else if (stored_count >= COUNT_W'(START_WORDS)) started_r <= 1'b1;
  end

  // pair select and format
  typedef logic signed [ROUND_W-1:0] round_t;

  let saturate_sample(value) =
      sample_t'(value > round_t'(SAMPLE_MAX) ? round_t'(SAMPLE_MAX) : value < round_t'(SAMPLE_MIN) ?
                round_t'(SAMPLE_MIN) : value); let round_sample(value) = saturate_sample(
      (round_t'(value) + round_t'(1)) >>> 1
  );

  pair_t head_pair;
  adapt_pair_t head_adapt;

  assign head_adapt = head_word[head_part*PLAY_PAIR_W+:PLAY_PAIR_W];

  always_comb begin
    if (head_tag.mem == CAP_MEM_REF) begin
      head_pair = head_word[head_part*REF_PAIR_W+:REF_PAIR_W];
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        head_pair[lane].i = round_sample(head_adapt[lane].i);
        head_pair[lane].q = round_sample(head_adapt[lane].q);
      end
    end
  end

  logic [CAP_INDEX_W-1:0] head_index;

  assign head_index = {head_tag.addr, head_part, 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      o_play.valid <= 1'b0;
      o_play.first <= 1'b0;
      o_new <= 1'b0;
    end else begin
      o_play.valid <= started_r;
      o_play.first <= started_r && head_index == '0;
      o_new <= started_r && head_tag.first_word && head_part == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_play.pair <= head_pair;
    o_index <= head_index;
    o_buffer <= head_tag.mem;
  end

  assign o_active = active_r;

`ifndef SYNTHESIS
  // read data arrives exactly CAP_RD_LATENCY clocks after the grant
  property p_read_latency;
    @(posedge i_clk) disable iff (!i_rst_n) i_rsp.rvalid == arrival.valid;
  endproperty
  a_read_latency :
  assert property (p_read_latency);

  property p_hold_request;
    @(posedge i_clk) disable iff (!i_rst_n) req_valid_r && !i_rsp.gnt |=> req_valid_r && $stable(
        req_tag_r
    );
  endproperty
  a_hold_request :
  assert property (p_hold_request);

  // no gap once the output has started
  property p_no_gap;
    @(posedge i_clk) disable iff (!i_rst_n) started_r |-> head_valid;
  endproperty
  a_no_gap :
  assert property (p_no_gap);

  logic [CAP_INDEX_W-1:0] index_mask;
  logic [CAP_INDEX_W-1:0] expected_index_r;
  logic expect_r;

  assign index_mask = {addr_mask_r, PART_W'('1), 1'b1};

  always_ff @(posedge i_clk) begin
    expect_r <= i_rst_n && !clear && o_play.valid;
    expected_index_r <= (o_index + CAP_INDEX_W'(2)) & index_mask;
  end

  property p_index_steps;
    @(posedge i_clk) disable iff (!i_rst_n) expect_r && o_play.valid |-> o_index == expected_index_r;
  endproperty
  a_index_steps :
  assert property (p_index_steps);
`endif

endmodule
