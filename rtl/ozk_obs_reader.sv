module ozk_obs_reader
  import ozk_pkg::*;
#(
    parameter int SAMPLE_BITS = SAMPLE_W,
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_run,
    input cap_mem_e i_mem,
    input logic [CAP_ADDR_W-1:0] i_addr,
    input logic [CAP_ADDR_W-1:0] i_addr_mask,

    output cap_req_t o_req,
    input  cap_rsp_t i_rsp,

    input logic i_take,
    output logic [4*SAMPLE_BITS-1:0] o_pair,
    output logic [$clog2(DEPTH+1)-1:0] o_words,
    output logic o_idle
);

  localparam int PAIR_BITS = 4 * SAMPLE_BITS;
  localparam int WORD_BITS = CAP_WORD_SAMPLES * 2 * SAMPLE_BITS;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PAIRS = CAP_WORD_SAMPLES / 2;

  logic [WORD_BITS-1:0] fifo_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] flight_r;
  logic [1:0] position_r;
  logic req_r;
  cap_mem_e mem_r;
  logic [CAP_ADDR_W-1:0] addr_r;
  logic [CAP_ADDR_W-1:0] mask_r;
  logic issue;
  logic pop;
  logic [WORD_BITS-1:0] head;

  assign issue = i_run && !req_r && count_r + flight_r < COUNT_W'(DEPTH);
  assign pop   = i_take && position_r == 2'(PAIRS - 1);

  // requests, one word ahead while there is room
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
    end else if (issue) begin
      req_r <= 1'b1;
    end else if (i_rsp.gnt) begin
      req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mem_r  <= i_mem;
      addr_r <= i_addr & i_addr_mask;
      mask_r <= i_addr_mask;
    end else if (req_r && i_rsp.gnt) begin
      addr_r <= (addr_r + CAP_ADDR_W'(1)) & mask_r;
    end
  end

  assign o_req.req = req_r;
  assign o_req.we = 1'b0;
  assign o_req.mem = mem_r;
  assign o_req.addr = addr_r;
  assign o_req.wdata = '0;

  // word buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      flight_r <= '0;
      position_r <= '0;
    end else begin
      if (i_rsp.rvalid) begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      end
      count_r  <= count_r + COUNT_W'(i_rsp.rvalid) - COUNT_W'(pop);
      flight_r <= flight_r + COUNT_W'(issue) - COUNT_W'(i_rsp.rvalid);
      if (i_take) begin
        position_r <= position_r + 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rsp.rvalid) begin
      fifo_r[wr_ptr_r] <= i_rsp.rdata[WORD_BITS-1:0];
    end
  end

  assign head = fifo_r[rd_ptr_r];
  assign o_pair = head[position_r*PAIR_BITS+:PAIR_BITS];
  assign o_words = count_r;
  assign o_idle = !req_r && flight_r == '0;

`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> count_r != '0);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp.rvalid |-> count_r < COUNT_W'(DEPTH) || pop);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
`endif

endmodule
