module ozk_corr_reader
  import ozk_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_start,
    input logic                    i_abort,
    input logic                    i_rhs,
    input cap_mem_e                i_rhs_mem,
    input logic     [CAP_ADDR_W:0] i_words,

    output cap_req_t o_req,
    input  cap_rsp_t i_rsp,

    input  logic      i_take,
    output logic      o_ready,
    output iq_t       o_x,
    output adapt_iq_t o_r,
    output logic      o_idle
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int POSITION_W = $clog2(CAP_WORD_SAMPLES);
  localparam int REF_SAMPLE_W = 2 * SAMPLE_W;
  localparam int PLAY_SAMPLE_W = 2 * ADAPT_W;

  logic run_r;
  logic rhs_r;
  cap_mem_e rhs_mem_r;
  logic [CAP_ADDR_W:0] words_r;

  logic req_r;
  logic req_play_r;
  logic [CAP_ADDR_W-1:0] addr_r;
  logic [CAP_ADDR_W:0] ref_issued_r;
  logic [CAP_ADDR_W:0] play_issued_r;
  logic [CAP_RD_LATENCY-1:0] return_play_r;

  logic [REF_WORD_W-1:0] ref_fifo_r[DEPTH];
  logic [PLAY_WORD_W-1:0] play_fifo_r[DEPTH];
  logic [PTR_W-1:0] ref_wr_ptr_r;
  logic [PTR_W-1:0] ref_rd_ptr_r;
  logic [PTR_W-1:0] play_wr_ptr_r;
  logic [PTR_W-1:0] play_rd_ptr_r;
  logic [COUNT_W-1:0] ref_count_r;
  logic [COUNT_W-1:0] play_count_r;
  logic [COUNT_W-1:0] ref_flight_r;
  logic [COUNT_W-1:0] play_flight_r;
  logic [POSITION_W-1:0] position_r;

  logic want_ref;
  logic want_play;
  logic issue;
  logic issue_play;
  logic granted;
  logic ref_return;
  logic play_return;
  logic pop;
  logic [REF_WORD_W-1:0] ref_head;
  logic [PLAY_WORD_W-1:0] play_head;

  // request choice, the memory that is behind goes first
  assign want_ref = ref_issued_r != words_r && ref_count_r + ref_flight_r < COUNT_W'(DEPTH);
  assign want_play = rhs_r && play_issued_r != words_r &&
      play_count_r + play_flight_r < COUNT_W'(DEPTH);
  assign issue = run_r && !req_r && (want_ref || want_play);
  assign issue_play = want_play && (!want_ref || play_issued_r < ref_issued_r);
  assign granted = req_r && i_rsp.gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (i_abort) begin
      run_r <= 1'b0;
    end else if (i_start) begin
      run_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rhs_r <= i_rhs;
      rhs_mem_r <= i_rhs_mem;
      words_r <= i_words;
    end
  end

  // Only the memory of the word is kept with a read. A grant comes at most
  // once in CAP_SLOTS clocks, so one tag per clock of latency is enough.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
    end else if (issue) begin
      req_r <= 1'b1;
    end else if (granted) begin
      req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      ref_issued_r  <= '0;
      play_issued_r <= '0;
    end else if (issue) begin
      req_play_r <= issue_play;
      addr_r <= issue_play ? play_issued_r[CAP_ADDR_W-1:0] : ref_issued_r[CAP_ADDR_W-1:0];
      if (issue_play) begin
        play_issued_r <= play_issued_r + (CAP_ADDR_W + 1)'(1);
      end else begin
        ref_issued_r <= ref_issued_r + (CAP_ADDR_W + 1)'(1);
      end
    end
  end

  assign o_req.req = req_r;
  assign o_req.we = 1'b0;
  assign o_req.mem = req_play_r ? rhs_mem_r : CAP_MEM_REF;
  assign o_req.addr = addr_r;
  assign o_req.wdata = '0;

  always_ff @(posedge i_clk) begin
    return_play_r <= {return_play_r[CAP_RD_LATENCY-2:0], req_play_r};
  end

  assign ref_return = i_rsp.rvalid && !return_play_r[CAP_RD_LATENCY-1];
  assign play_return = i_rsp.rvalid && return_play_r[CAP_RD_LATENCY-1];

  // word buffers
  assign o_ready = ref_count_r != '0 && (!rhs_r || play_count_r != '0);
  assign pop = i_take && position_r == POSITION_W'(CAP_WORD_SAMPLES - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      ref_wr_ptr_r <= '0;
      ref_rd_ptr_r <= '0;
      play_wr_ptr_r <= '0;
      play_rd_ptr_r <= '0;
      ref_count_r <= '0;
      play_count_r <= '0;
      ref_flight_r <= '0;
      play_flight_r <= '0;
      position_r <= '0;
    end else begin
      if (ref_return) begin
        ref_wr_ptr_r <= ref_wr_ptr_r + PTR_W'(1);
      end
      if (play_return) begin
        play_wr_ptr_r <= play_wr_ptr_r + PTR_W'(1);
      end
      if (pop) begin
        ref_rd_ptr_r  <= ref_rd_ptr_r + PTR_W'(1);
        play_rd_ptr_r <= play_rd_ptr_r + PTR_W'(rhs_r);
      end
      if (i_take) begin
        position_r <= position_r + POSITION_W'(1);
      end
      ref_count_r   <= ref_count_r + COUNT_W'(ref_return) - COUNT_W'(pop);
      play_count_r  <= play_count_r + COUNT_W'(play_return) - COUNT_W'(pop && rhs_r);
      ref_flight_r  <= ref_flight_r + COUNT_W'(issue && !issue_play) - COUNT_W'(ref_return);
      play_flight_r <= play_flight_r + COUNT_W'(issue && issue_play) - COUNT_W'(play_return);
    end
  end

  // Read data goes straight into the buffer registers. After an abort the
  // words still in flight land there and are cleared by the next start.
  always_ff @(posedge i_clk) begin
    if (ref_return) begin
      ref_fifo_r[ref_wr_ptr_r] <= i_rsp.rdata[REF_WORD_W-1:0];
    end
    if (play_return) begin
      play_fifo_r[play_wr_ptr_r] <= i_rsp.rdata[PLAY_WORD_W-1:0];
    end
  end

  assign ref_head = ref_fifo_r[ref_rd_ptr_r];
  assign play_head = play_fifo_r[play_rd_ptr_r];
  assign o_x = iq_t'(ref_head[position_r*REF_SAMPLE_W+:REF_SAMPLE_W]);
  assign o_r = adapt_iq_t'(play_head[position_r*PLAY_SAMPLE_W+:PLAY_SAMPLE_W]);
  assign o_idle = !req_r && ref_flight_r == '0 && play_flight_r == '0;

`ifndef SYNTHESIS
  a_ref_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_return |-> ref_count_r < COUNT_W'(DEPTH));

  a_play_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      play_return |-> play_count_r < COUNT_W'(DEPTH));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_ready);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r && !i_rsp.gnt |=> req_r && $stable(
      o_req.mem
  ) && $stable(
      o_req.addr
  ));

  a_play_only_in_rhs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r && req_play_r |-> rhs_r && (rhs_mem_r == CAP_MEM_PLAY0 || rhs_mem_r == CAP_MEM_PLAY1));

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);

  a_words_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_words != '0 && i_words <= (CAP_ADDR_W + 1)'(CAP_WORDS));
`endif

endmodule
