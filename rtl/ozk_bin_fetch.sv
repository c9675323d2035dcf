module ozk_bin_fetch
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_abort,
    input cap_mem_e i_play_buffer,
    input logic [3:0] i_log2_n,

    output cap_req_t o_cap_req,
    input  cap_rsp_t i_cap_rsp,

    input  logic      i_take,
    output logic      o_valid,
    output iq_t       o_ref,
    output adapt_iq_t o_play,
    output logic      o_idle
);

  localparam int ENTRIES = 2;
  localparam int PTR_W = 1;
  localparam int COUNT_W = 2;
  localparam int WORD_SHIFT = $clog2(CAP_WORD_SAMPLES);
  localparam int POSITION_W = WORD_SHIFT;
  localparam int REF_SAMPLE_BITS = 2 * SAMPLE_W;
  localparam int PLAY_SAMPLE_BITS = 2 * ADAPT_W;

  typedef struct packed {
    logic [REF_WORD_W-1:0]  ref_word;
    logic [PLAY_WORD_W-1:0] play_word;
  } entry_t;

  logic active_r;
  cap_mem_e play_buffer_r;
  logic [CAP_ADDR_W:0] words_r;
  logic [CAP_ADDR_W:0] issued_r;
  logic req_r;
  logic req_play_r;
  logic [CAP_ADDR_W-1:0] addr_r;
  logic [COUNT_W-1:0] allocated_r;
  logic [COUNT_W-1:0] in_flight_r;
  logic return_play_r;
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [POSITION_W-1:0] position_r;
  logic [ENTRIES-1:0] full_r;
  entry_t entry_r[ENTRIES];

  logic granted;
  logic issue_ref;
  logic pop;
  logic [CAP_ADDR_W:0] words;

  assign words = (CAP_ADDR_W + 1)'(1) << (i_log2_n - 4'(WORD_SHIFT));
  assign granted = req_r && i_cap_rsp.gnt;
  assign issue_ref = active_r && !req_r && issued_r != words_r && allocated_r != COUNT_W'(ENTRIES);
  assign pop = i_take && o_valid && position_r == POSITION_W'(CAP_WORD_SAMPLES - 1);

  // requests, REF then PLAY for every word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      req_r <= 1'b0;
      req_play_r <= 1'b0;
      issued_r <= '0;
      words_r <= '0;
      allocated_r <= '0;
    end else begin
      if (i_start) begin
        active_r <= 1'b1;
        play_buffer_r <= i_play_buffer;
        words_r <= words;
        issued_r <= '0;
        allocated_r <= '0;
      end else if (i_abort) begin
        active_r <= 1'b0;
      end

      if (issue_ref && !i_abort) begin
        req_r <= 1'b1;
        req_play_r <= 1'b0;
        addr_r <= issued_r[CAP_ADDR_W-1:0];
      end else if (granted && !req_play_r && active_r && !i_abort) begin
        req_play_r <= 1'b1;
      end else if (granted) begin
        req_r <= 1'b0;
        if (req_play_r) begin
          issued_r <= issued_r + 1'b1;
        end
      end

      if (!i_start) begin
        allocated_r <= allocated_r + COUNT_W'(issue_ref && !i_abort) - COUNT_W'(pop);
      end
    end
  end

  assign o_cap_req = '{
          req: req_r,
          we: 1'b0,
          mem: req_play_r ? play_buffer_r : CAP_MEM_REF,
          addr: addr_r,
          wdata: '0
      };

  // returns, registered straight into the entry being filled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r   <= '0;
      return_play_r <= 1'b0;
      write_ptr_r   <= '0;
    end else begin
      in_flight_r <= in_flight_r + COUNT_W'(granted) - COUNT_W'(i_cap_rsp.rvalid);
      if (i_start) begin
        return_play_r <= 1'b0;
        write_ptr_r   <= '0;
      end else if (i_cap_rsp.rvalid && active_r) begin
        return_play_r <= !return_play_r;
        if (return_play_r) begin
          write_ptr_r <= write_ptr_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cap_rsp.rvalid && active_r) begin
      if (return_play_r) begin
        entry_r[write_ptr_r].play_word <= i_cap_rsp.rdata[PLAY_WORD_W-1:0];
      end else begin
        entry_r[write_ptr_r].ref_word <= i_cap_rsp.rdata[REF_WORD_W-1:0];
      end
    end
  end

  // sample output, one position of the oldest full entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      read_ptr_r <= '0;
      position_r <= '0;
    end else if (i_start || i_abort) begin
      full_r <= '0;
      read_ptr_r <= '0;
      position_r <= '0;
    end else begin
      if (i_cap_rsp.rvalid && active_r && return_play_r) begin
        full_r[write_ptr_r] <= 1'b1;
      end
      if (i_take && o_valid) begin
        position_r <= position_r + 1'b1;
      end
      if (pop) begin
        full_r[read_ptr_r] <= 1'b0;
        read_ptr_r <= read_ptr_r + 1'b1;
      end
    end
  end

  assign o_valid = active_r && full_r[read_ptr_r];
  assign o_ref   = entry_r[read_ptr_r].ref_word[REF_SAMPLE_BITS*position_r+:REF_SAMPLE_BITS];
  assign o_play  = entry_r[read_ptr_r].play_word[PLAY_SAMPLE_BITS*position_r+:PLAY_SAMPLE_BITS];
  assign o_idle  = !req_r && in_flight_r == '0;

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cap_req.req && !i_cap_rsp.gnt |=> o_cap_req.req && $stable(
      o_cap_req.mem
  ) && $stable(
      o_cap_req.addr
  ));

  a_no_overfill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cap_rsp.rvalid && active_r && return_play_r |-> !full_r[write_ptr_r]);

  a_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_rsp.rvalid |-> in_flight_r != '0);

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);

  a_allocation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) allocated_r <= COUNT_W'(ENTRIES));

  a_gnt_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_rsp.gnt |-> req_r);
`endif

endmodule
