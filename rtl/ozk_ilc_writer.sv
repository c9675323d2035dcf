module ozk_ilc_writer
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_abort,
    input cap_mem_e i_mem,

    input logic i_valid,
    // verilator lint_off UNUSEDSIGNAL
    // lane 0 index of a pair is even, and a write port returns no data
    input logic [CAP_INDEX_W-1:0] i_index,
    input adapt_pair_t i_pair,

    output cap_req_t o_req,
    input cap_rsp_t i_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic o_idle
);

  localparam int PAIRS = CAP_WORD_SAMPLES / 2;
  localparam int PART_W = $clog2(PAIRS);
  localparam int QUEUE_WORDS = 2;
  localparam int PAIR_W = $bits(adapt_pair_t);

  typedef struct packed {
    logic [CAP_ADDR_W-1:0]  addr;
    logic [PLAY_WORD_W-1:0] data;
  } entry_t;

  // word assembly
  logic [PART_W-1:0] part;
  adapt_pair_t assembled_r[PAIRS-1];
  logic complete;
  entry_t complete_entry;

  assign part = i_index[1+:PART_W];
  assign complete = i_valid && part == PART_W'(PAIRS - 1);

  always_ff @(posedge i_clk) begin
    if (i_valid && !complete) assembled_r[part] <= i_pair;
  end

  always_comb begin
    complete_entry.addr = i_index[CAP_INDEX_W-1-:CAP_ADDR_W];
    complete_entry.data[PAIR_W*(PAIRS-1)+:PAIR_W] = i_pair;
    for (int index = 0; index < PAIRS - 1; index++) begin
      complete_entry.data[PAIR_W*index+:PAIR_W] = assembled_r[index];
    end
  end

  // write queue
  entry_t queue_r[QUEUE_WORDS];
  logic [QUEUE_WORDS-1:0] full_r;
  logic granted;

  assign granted = full_r[0] && i_rsp.gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      full_r <= '0;
    end else if (i_abort) begin
      full_r <= {1'b0, full_r[0] && !granted};
    end else begin
      case ({
        complete, granted
      })
        2'b10:   full_r <= {full_r[0], 1'b1};
        2'b01:   full_r <= {1'b0, full_r[1]};
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (granted) queue_r[0] <= queue_r[1];
    if (complete) begin
      if (granted) begin
        if (full_r[1]) queue_r[1] <= complete_entry;
        else queue_r[0] <= complete_entry;
      end else if (full_r[0]) begin
        queue_r[1] <= complete_entry;
      end else begin
        queue_r[0] <= complete_entry;
      end
    end
  end

  always_comb begin
    o_req = '0;
    o_req.req = full_r[0];
    o_req.we = 1'b1;
    o_req.mem = i_mem;
    o_req.addr = queue_r[0].addr;
    o_req.wdata = OBS_WORD_W'(queue_r[0].data);
  end

  assign o_idle = full_r == '0;

`ifndef SYNTHESIS
  property p_queue_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) complete |-> !full_r[1] || granted;
  endproperty
  a_queue_no_overflow :
  assert property (p_queue_no_overflow);

  property p_queue_packed;
    @(posedge i_clk) disable iff (!i_rst_n) full_r[1] |-> full_r[0];
  endproperty
  a_queue_packed :
  assert property (p_queue_packed);

  // pairs of a word arrive in order, one word per four pairs
  logic [PART_W-1:0] expected_part_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) expected_part_r <= '0;
    else if (i_valid) expected_part_r <= part + 1'b1;
  end

  property p_pairs_in_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_valid |-> part == expected_part_r;
  endproperty
  a_pairs_in_order :
  assert property (p_pairs_in_order);

  // successive writes go to successive words
  logic [CAP_ADDR_W-1:0] last_addr_r;
  logic written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) written_r <= 1'b0;
    else if (granted) written_r <= 1'b1;
    if (granted) last_addr_r <= queue_r[0].addr;
  end

  property p_one_write_per_word;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) granted && written_r |->
      queue_r[0].addr == last_addr_r + 1'b1 || queue_r[0].addr == '0;
  endproperty
  a_one_write_per_word :
  assert property (p_one_write_per_word);

  property p_hold_request;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_req.req && !i_rsp.gnt |=> o_req.req && $stable(
        o_req.addr
    ) && $stable(
        o_req.wdata
    );
  endproperty
  a_hold_request :
  assert property (p_hold_request);
`endif

endmodule
