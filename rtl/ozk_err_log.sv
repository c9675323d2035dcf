module ozk_err_log
  import ozk_pkg::*;
#(
    parameter int DEPTH = 16,
    parameter int PORTS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input log_entry_t [PORTS-1:0] i_push,
    input logic i_pop,
    input logic i_clear_overflow,

    output log_entry_t o_head,
    output logic [$clog2(DEPTH+1)-1:0] o_count,
    output logic o_overflow,
    output logic o_dropped
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  log_entry_t [DEPTH-1:0] entry_r, entry_nxt;
  logic [PTR_W-1:0] head_r, head_nxt;
  logic [COUNT_W-1:0] count_r, count_nxt;
  logic overflow_r, overflow_nxt;
  logic dropped;
  logic pop;

  assign pop = i_pop && count_r != '0;

  // entries go in port order behind the survivors of a pop
  always_comb begin
    logic [COUNT_W-1:0] fill;
    logic [  PTR_W-1:0] slot;

    slot = '0;
    entry_nxt = entry_r;
    head_nxt = pop ? head_r + PTR_W'(1) : head_r;
    fill = pop ? count_r - COUNT_W'(1) : count_r;
    dropped = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (i_push[p].valid) begin
        if (fill == COUNT_W'(DEPTH)) begin
          dropped = 1'b1;
        end else begin
          slot = head_nxt + PTR_W'(fill);
          entry_nxt[slot] = i_push[p];
          fill = fill + COUNT_W'(1);
        end
      end
    end
    count_nxt = fill;
    overflow_nxt = dropped || (overflow_r && !i_clear_overflow);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      count_r <= '0;
      overflow_r <= 1'b0;
    end else begin
      head_r <= head_nxt;
      count_r <= count_nxt;
      overflow_r <= overflow_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  assign o_head = count_r != '0 ? entry_r[head_r] : '0;
  assign o_count = count_r;
  assign o_overflow = overflow_r;
  assign o_dropped = dropped;

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dropped |-> count_nxt == COUNT_W'(DEPTH));

  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r != '0 |-> o_head.valid);
`endif

endmodule
