module ozk_word_gearbox #(
    parameter  int DEPTH   = 4,
    parameter  int WORD_W  = 288,
    parameter  int TAG_W   = 1,
    parameter  int PARTS   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PART_W  = $clog2(PARTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_push,
    input logic [WORD_W-1:0] i_word,
    input logic [TAG_W-1:0] i_tag,

    input logic i_next,
    output logic o_valid,
    output logic [WORD_W-1:0] o_word,
    output logic [TAG_W-1:0] o_tag,
    output logic [PART_W-1:0] o_part,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [WORD_W-1:0] word_r[DEPTH];
  logic [TAG_W-1:0] tag_r[DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic [PART_W-1:0] part_r;
  logic pop;

  assign pop = i_next && part_r == PART_W'(PARTS - 1);

  // storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      word_r[tail_r] <= i_word;
      tag_r[tail_r]  <= i_tag;
    end
  end

  // pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      part_r  <= '0;
    end else begin
      if (i_push) tail_r <= tail_r == PTR_W'(DEPTH - 1) ? '0 : tail_r + 1'b1;
      if (pop) head_r <= head_r == PTR_W'(DEPTH - 1) ? '0 : head_r + 1'b1;
      if (i_next) part_r <= part_r + 1'b1;
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
    end
  end

  assign o_valid = count_r != '0;
  assign o_word  = word_r[head_r];
  assign o_tag   = tag_r[head_r];
  assign o_part  = part_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_push |-> count_r < COUNT_W'(DEPTH) || pop;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_next |-> o_valid;
  endproperty
  a_no_underflow :
  assert property (p_no_underflow);
`endif

endmodule
