module ozk_obs_search_stream
  import ozk_pkg::*;
#(
    parameter int PASS_LAGS = 16,
    parameter int PASS_W = 5,
    parameter int CORR_W = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic [CAP_ADDR_W-1:0] i_ref_base,
    input logic [$clog2(CAP_WORD_SAMPLES)-1:0] i_ref_offset,
    input logic [CAP_ADDR_W-1:0] i_word_mask,
    input cap_mem_e i_obs_mem,
    input logic [PASS_W-1:0] i_last_pass,

    output cap_req_t o_ref_req,
    input  cap_rsp_t i_ref_rsp,
    output cap_req_t o_obs_req,
    input  cap_rsp_t i_obs_rsp,

    output logic o_busy,
    output logic o_pass_done,
    output logic signed [PASS_LAGS-1:0][1:0][CORR_W-1:0] o_sum
);

  localparam int WORD_LSB = $clog2(CAP_WORD_SAMPLES);
  localparam int SEARCH_WORDS = 128;
  localparam int WINDOW_WORDS = 4;
  localparam int STORE_WORDS = 3;
  localparam int PASS_WORDS = SEARCH_WORDS + WINDOW_WORDS - 1;
  localparam int LAST_WORD = PASS_WORDS - 1;
  localparam int WORD_W = $clog2(PASS_WORDS);
  localparam int OBS_COUNT_W = $clog2(SEARCH_WORDS);
  localparam int FIFO_DEPTH = 4;
  localparam int PTR_W = $clog2(FIFO_DEPTH);
  localparam int LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int SEARCH_WORD_W = CAP_WORD_SAMPLES * 2 * SAMPLE_W;
  localparam int PAIR_SAMPLES = 2;
  localparam int SLICE = PASS_LAGS + PAIR_SAMPLES - 1;
  localparam int MULT_W = 2 * SAMPLE_W;
  localparam int TERM_W = MULT_W + 1;
  localparam int PAIR_HIGH_W = 3;
  localparam int LOW_W = 32;
  localparam int HIGH_W = CORR_W - LOW_W;
  localparam int MAC_STAGES = 4;
  localparam int I = 1;
  localparam int Q = 0;

  typedef logic [SEARCH_WORD_W-1:0] search_word_t;

  // search parameters
  logic [CAP_ADDR_W-1:0] word_mask_r;
  logic [WORD_LSB-1:0] ref_offset_r;
  logic [PASS_W-1:0] last_pass_r;
  cap_mem_e obs_mem_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      word_mask_r <= i_word_mask;
      ref_offset_r <= i_ref_offset;
      last_pass_r <= i_last_pass;
      obs_mem_r <= i_obs_mem;
    end
  end

  // word buffers in front of the window
  logic [LEVEL_W-1:0] ref_level_r;
  logic [LEVEL_W-1:0] obs_level_r;
  logic [LEVEL_W-1:0] ref_flight_r;
  logic [LEVEL_W-1:0] obs_flight_r;
  logic [1:0] ref_pop;
  logic obs_pop;
  search_word_t ref_fifo_r[FIFO_DEPTH];
  search_word_t obs_fifo_r[FIFO_DEPTH];
  logic [PTR_W-1:0] ref_wr_r;
  logic [PTR_W-1:0] ref_rd_r;
  logic [PTR_W-1:0] obs_wr_r;
  logic [PTR_W-1:0] obs_rd_r;
  search_word_t ref_head[2];
  search_word_t obs_head;
  search_word_t obs_top;

  // REF reads, words 2 to 4 of every pass after the first come from the store
  logic ref_req_r;
  logic ref_more_r;
  logic ref_issue;
  logic [CAP_ADDR_W-1:0] ref_addr_r;
  logic [CAP_ADDR_W-1:0] ref_base_r;
  logic [WORD_W-1:0] ref_word_r;
  logic [PASS_W-1:0] ref_pass_r;

  assign ref_issue = ref_more_r && !ref_req_r && ref_level_r + ref_flight_r < LEVEL_W'(FIFO_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_req_r  <= 1'b0;
      ref_more_r <= 1'b0;
    end else begin
      if (ref_issue) begin
        ref_req_r <= 1'b1;
      end else if (i_ref_rsp.gnt) begin
        ref_req_r <= 1'b0;
      end
      if (i_start) begin
        ref_more_r <= 1'b1;
      end else if (ref_issue && ref_word_r == WORD_W'(LAST_WORD) && ref_pass_r == last_pass_r) begin
        ref_more_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      ref_base_r <= i_ref_base;
      ref_word_r <= '0;
      ref_pass_r <= '0;
    end else if (ref_issue) begin
      ref_addr_r <= (ref_base_r + CAP_ADDR_W'(ref_word_r)) & word_mask_r;
      if (ref_word_r == WORD_W'(LAST_WORD)) begin
        ref_base_r <= ref_base_r - CAP_ADDR_W'(PASS_LAGS / CAP_WORD_SAMPLES);
        ref_word_r <= '0;
        ref_pass_r <= ref_pass_r + PASS_W'(1);
      end else if (ref_word_r == WORD_W'(1) && ref_pass_r != '0) begin
        ref_word_r <= WORD_W'(STORE_WORDS + 2);
      end else begin
        ref_word_r <= ref_word_r + WORD_W'(1);
      end
    end
  end

  assign o_ref_req.req = ref_req_r;
  assign o_ref_req.we = 1'b0;
  assign o_ref_req.mem = CAP_MEM_REF;
  assign o_ref_req.addr = ref_addr_r;
  assign o_ref_req.wdata = '0;

  // OBS reads, the same 128 words in every pass
  logic obs_req_r;
  logic obs_more_r;
  logic obs_issue;
  logic [CAP_ADDR_W-1:0] obs_addr_r;
  logic [OBS_COUNT_W-1:0] obs_word_r;
  logic [PASS_W-1:0] obs_pass_r;

  assign obs_issue = obs_more_r && !obs_req_r && obs_level_r + obs_flight_r < LEVEL_W'(FIFO_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      obs_req_r  <= 1'b0;
      obs_more_r <= 1'b0;
    end else begin
      if (obs_issue) begin
        obs_req_r <= 1'b1;
      end else if (i_obs_rsp.gnt) begin
        obs_req_r <= 1'b0;
      end
      if (i_start) begin
        obs_more_r <= 1'b1;
      end else if (obs_issue && obs_word_r == OBS_COUNT_W'(SEARCH_WORDS - 1)
                   && obs_pass_r == last_pass_r) begin
        obs_more_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      obs_word_r <= '0;
      obs_pass_r <= '0;
    end else if (obs_issue) begin
      obs_addr_r <= CAP_ADDR_W'(obs_word_r);
      obs_word_r <= obs_word_r + OBS_COUNT_W'(1);
      if (obs_word_r == OBS_COUNT_W'(SEARCH_WORDS - 1)) begin
        obs_pass_r <= obs_pass_r + PASS_W'(1);
      end
    end
  end

  assign o_obs_req.req = obs_req_r;
  assign o_obs_req.we = 1'b0;
  assign o_obs_req.mem = obs_mem_r;
  assign o_obs_req.addr = obs_addr_r;
  assign o_obs_req.wdata = '0;

  // the OBS sum keeps its top 16 bits
  always_comb begin
    for (int s = 0; s < CAP_WORD_SAMPLES; s++) begin
      obs_top[s*2*SAMPLE_W+SAMPLE_W+:SAMPLE_W] = i_obs_rsp.rdata[s*2*ACC_W+2*ACC_W-SAMPLE_W+:SAMPLE_W];
      obs_top[s*2*SAMPLE_W+:SAMPLE_W] = i_obs_rsp.rdata[s*2*ACC_W+ACC_W-SAMPLE_W+:SAMPLE_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      ref_level_r <= '0;
      obs_level_r <= '0;
      ref_flight_r <= '0;
      obs_flight_r <= '0;
      ref_wr_r <= '0;
      ref_rd_r <= '0;
      obs_wr_r <= '0;
      obs_rd_r <= '0;
    end else begin
      ref_level_r <= ref_level_r + LEVEL_W'(i_ref_rsp.rvalid) - LEVEL_W'(ref_pop);
      obs_level_r <= obs_level_r + LEVEL_W'(i_obs_rsp.rvalid) - LEVEL_W'(obs_pop);
      ref_flight_r <= ref_flight_r + LEVEL_W'(ref_issue) - LEVEL_W'(i_ref_rsp.rvalid);
      obs_flight_r <= obs_flight_r + LEVEL_W'(obs_issue) - LEVEL_W'(i_obs_rsp.rvalid);
      ref_wr_r <= ref_wr_r + PTR_W'(i_ref_rsp.rvalid);
      obs_wr_r <= obs_wr_r + PTR_W'(i_obs_rsp.rvalid);
      ref_rd_r <= ref_rd_r + ref_pop;
      obs_rd_r <= obs_rd_r + PTR_W'(obs_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ref_rsp.rvalid) begin
      ref_fifo_r[ref_wr_r] <= i_ref_rsp.rdata[SEARCH_WORD_W-1:0];
    end
    if (i_obs_rsp.rvalid) begin
      obs_fifo_r[obs_wr_r] <= obs_top;
    end
  end

  assign ref_head[0] = ref_fifo_r[ref_rd_r];
  assign ref_head[1] = ref_fifo_r[ref_rd_r+PTR_W'(1)];
  assign obs_head = obs_fifo_r[obs_rd_r];

  // Each MAC round moves the window on by one REF word and takes one OBS
  // word. A pass after the first loads words 0 to 3 at once, two fresh and
  // two from the store, so passes follow each other without a gap.
  logic [PASS_W-1:0] mac_pass_r;
  logic [WORD_W-1:0] mac_word_r;
  logic mac_more_r;
  logic round_r;
  logic round_first_r;
  logic round_last_r;
  logic [1:0] phase_r;
  logic free;
  logic later_pass;
  logic [1:0] ref_need;
  logic obs_need;
  logic advance;
  search_word_t [WINDOW_WORDS-1:0] window_r;
  search_word_t [STORE_WORDS-1:0] store_r;
  search_word_t mac_obs_r;

  assign free = !round_r || phase_r == 2'd3;
  assign later_pass = mac_pass_r != '0;
  assign obs_need = mac_word_r >= WORD_W'(WINDOW_WORDS - 1);

  always_comb begin
    ref_need = 2'd1;
    if (later_pass && mac_word_r == WORD_W'(WINDOW_WORDS - 1)) begin
      ref_need = 2'd2;
    end else if (later_pass && mac_word_r == WORD_W'(WINDOW_WORDS)) begin
      ref_need = 2'd0;
    end
  end

  assign advance = mac_more_r && free && ref_level_r >= LEVEL_W'(ref_need)
      && (!obs_need || obs_level_r != '0);
  assign ref_pop = advance ? ref_need : 2'd0;
  assign obs_pop = advance && obs_need;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_more_r <= 1'b0;
      round_r <= 1'b0;
      phase_r <= '0;
    end else begin
      if (i_start) begin
        mac_more_r <= 1'b1;
      end else if (advance && mac_word_r == WORD_W'(LAST_WORD) && mac_pass_r == last_pass_r) begin
        mac_more_r <= 1'b0;
      end
      if (advance && obs_need) begin
        round_r <= 1'b1;
        phase_r <= '0;
      end else if (round_r) begin
        round_r <= phase_r != 2'd3;
        phase_r <= phase_r + 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mac_pass_r <= '0;
      mac_word_r <= '0;
    end else if (advance) begin
      if (mac_word_r == WORD_W'(LAST_WORD)) begin
        mac_pass_r <= mac_pass_r + PASS_W'(1);
        mac_word_r <= WORD_W'(WINDOW_WORDS - 1);
      end else begin
        mac_word_r <= mac_word_r + WORD_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      round_first_r <= mac_word_r == WORD_W'(WINDOW_WORDS - 1);
      round_last_r  <= mac_word_r == WORD_W'(LAST_WORD);
      if (later_pass && mac_word_r == WORD_W'(WINDOW_WORDS - 1)) begin
        window_r <= {store_r[1], store_r[0], ref_head[1], ref_head[0]};
      end else if (later_pass && mac_word_r == WORD_W'(WINDOW_WORDS)) begin
        window_r <= {store_r[2], window_r[WINDOW_WORDS-1:1]};
      end else begin
        window_r <= {ref_head[0], window_r[WINDOW_WORDS-1:1]};
      end
      if (mac_word_r == WORD_W'(WINDOW_WORDS)) begin
        store_r <= window_r[STORE_WORDS-1:0];
      end
      if (obs_need) begin
        mac_obs_r <= obs_head;
      end
    end
  end

  // two OBS samples a clock against the REF slice of all lags
  logic [CAP_WORD_SAMPLES*WINDOW_WORDS*2*SAMPLE_W-1:0] window_flat;
  logic [WORD_LSB+1:0] slice_start;
  iq_t [PAIR_SAMPLES-1:0] obs_operand_r;
  iq_t [SLICE-1:0] ref_operand_r;
  logic [MAC_STAGES-1:0] mac_valid_r;
  logic [MAC_STAGES-1:0] mac_first_r;
  logic [MAC_STAGES-1:0] mac_last_r;

  assign window_flat = window_r;
  assign slice_start = (WORD_LSB + 2)'(ref_offset_r) + (WORD_LSB + 2)'({phase_r, 1'b0});

  always_ff @(posedge i_clk) begin
    if (round_r) begin
      for (int s = 0; s < PAIR_SAMPLES; s++) begin
        obs_operand_r[s] <= mac_obs_r[(2*int'(phase_r)+s)*2*SAMPLE_W+:2*SAMPLE_W];
      end
      for (int k = 0; k < SLICE; k++) begin
        ref_operand_r[k] <= window_flat[(int'(slice_start)+k)*2*SAMPLE_W+:2*SAMPLE_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_valid_r <= '0;
      mac_first_r <= '0;
      mac_last_r  <= '0;
    end else begin
      mac_valid_r <= {mac_valid_r[MAC_STAGES-2:0], round_r};
      mac_first_r <= {mac_first_r[MAC_STAGES-2:0], round_r && round_first_r && phase_r == 2'd0};
      mac_last_r  <= {mac_last_r[MAC_STAGES-2:0], round_r && round_last_r && phase_r == 2'd3};
    end
  end

  // lag t of sample s reads REF at slice position s + 15 - t
  logic signed [PASS_LAGS-1:0][PAIR_SAMPLES-1:0][3:0][MULT_W-1:0] product_r;
  logic signed [PASS_LAGS-1:0][PAIR_SAMPLES-1:0][1:0][TERM_W-1:0] term_r;
  logic [PASS_LAGS-1:0][1:0][LOW_W:0] pair_low_r;
  logic signed [PASS_LAGS-1:0][1:0][PAIR_HIGH_W-1:0] pair_high_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < PASS_LAGS; t++) begin
      for (int s = 0; s < PAIR_SAMPLES; s++) begin
        product_r[t][s][3] <= $signed(
            obs_operand_r[s].i
        ) * $signed(
            ref_operand_r[s+PASS_LAGS-1-t].i
        );
        product_r[t][s][2] <= $signed(
            obs_operand_r[s].q
        ) * $signed(
            ref_operand_r[s+PASS_LAGS-1-t].q
        );
        product_r[t][s][1] <= $signed(
            obs_operand_r[s].q
        ) * $signed(
            ref_operand_r[s+PASS_LAGS-1-t].i
        );
        product_r[t][s][0] <= $signed(
            obs_operand_r[s].i
        ) * $signed(
            ref_operand_r[s+PASS_LAGS-1-t].q
        );
        term_r[t][s][I] <= TERM_W'($signed(
            product_r[t][s][3]
        )) + TERM_W'($signed(
            product_r[t][s][2]
        ));
        term_r[t][s][Q] <= TERM_W'($signed(
            product_r[t][s][1]
        )) - TERM_W'($signed(
            product_r[t][s][0]
        ));
      end
      // the two samples of a pair add their low words and their sign bits apart
      for (int c = 0; c < 2; c++) begin
        pair_low_r[t][c] <= {1'b0, term_r[t][0][c][LOW_W-1:0]} + {1'b0, term_r[t][1][c][LOW_W-1:0]};
        pair_high_r[t][c] <= PAIR_HIGH_W'($signed(
            term_r[t][0][c]
        ) >>> LOW_W) + PAIR_HIGH_W'($signed(
            term_r[t][1][c]
        ) >>> LOW_W);
      end
    end
  end

  // Sums of 32 low bits and a high word that takes their carry and the high
  // bits of the pair one clock later. The first term of a pass loads instead
  // of adding, and the finished sum of the previous pass is read on that same
  // clock.
  logic pair_valid;
  logic pair_first;
  logic pair_last;
  logic pass_done_r;
  logic [PASS_LAGS-1:0][1:0][LOW_W-1:0] addend;
  logic signed [PASS_LAGS-1:0][1:0][HIGH_W-1:0] addend_high;
  logic [PASS_LAGS-1:0][1:0][LOW_W:0] low_sum;
  logic [PASS_LAGS-1:0][1:0][LOW_W-1:0] low_r;
  logic [PASS_LAGS-1:0][1:0] carry_r;
  logic signed [PASS_LAGS-1:0][1:0][HIGH_W-1:0] upper_r;
  logic signed [PASS_LAGS-1:0][1:0][HIGH_W-1:0] high_r;

  assign pair_valid = mac_valid_r[MAC_STAGES-1];
  assign pair_first = mac_first_r[MAC_STAGES-1];
  assign pair_last  = mac_last_r[MAC_STAGES-1];

  always_comb begin
    for (int t = 0; t < PASS_LAGS; t++) begin
      for (int c = 0; c < 2; c++) begin
        addend[t][c] = pair_valid ? pair_low_r[t][c][LOW_W-1:0] : '0;
        addend_high[t][c] = pair_valid ?
            HIGH_W'($signed(pair_high_r[t][c])) + HIGH_W'(pair_low_r[t][c][LOW_W]) : '0;
        low_sum[t][c] = {1'b0, pair_first ? '0 : low_r[t][c]} + {1'b0, addend[t][c]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < PASS_LAGS; t++) begin
      for (int c = 0; c < 2; c++) begin
        low_r[t][c]   <= low_sum[t][c][LOW_W-1:0];
        carry_r[t][c] <= low_sum[t][c][LOW_W];
        upper_r[t][c] <= addend_high[t][c];
        high_r[t][c]  <= pair_first ? '0 : high_r[t][c] + upper_r[t][c] + HIGH_W'(carry_r[t][c]);
      end
    end
  end

  logic sums_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sums_ready_r <= 1'b0;
      pass_done_r  <= 1'b0;
    end else begin
      sums_ready_r <= pair_valid && pair_last;
      pass_done_r  <= sums_ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sums_ready_r) begin
      for (int t = 0; t < PASS_LAGS; t++) begin
        for (int c = 0; c < 2; c++) begin
          o_sum[t][c] <= {high_r[t][c] + upper_r[t][c] + HIGH_W'(carry_r[t][c]), low_r[t][c]};
        end
      end
    end
  end

  assign o_pass_done = pass_done_r;
  assign o_busy = mac_more_r || round_r || mac_valid_r != '0 || sums_ready_r || pass_done_r;

`ifndef SYNTHESIS
  // low in the first clock out of reset, whose $past values predate the reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_ref_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_level_r <= LEVEL_W'(FIFO_DEPTH) && (!i_ref_rsp.rvalid || ref_flight_r != '0));

  a_obs_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      obs_level_r <= LEVEL_W'(FIFO_DEPTH) && (!i_obs_rsp.rvalid || obs_flight_r != '0));

  a_words_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ref_more_r && !obs_more_r && !mac_more_r |-> ref_level_r == '0 && obs_level_r == '0);

  a_first_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      past_valid_r && pair_first |-> pair_valid && ($past(
      pair_valid && pair_last
  ) || !$past(
      pair_valid
  )));
`endif

endmodule
