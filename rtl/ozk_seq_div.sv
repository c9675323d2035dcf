module ozk_seq_div #(
    parameter int NUM_W = 32,
    parameter int DEN_W = 16
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_dividend,
    input  logic [DEN_W-1:0] i_divisor,
    output logic             o_busy,
    output logic             o_done,
    output logic [NUM_W-1:0] o_quotient,
    output logic [DEN_W-1:0] o_remainder,
    output logic             o_div_by_zero
);

  localparam int COUNT_W = $clog2(NUM_W + 1);

  logic busy_r;
  logic [COUNT_W-1:0] count_r;
  logic [DEN_W-1:0] divisor_r;
  logic [DEN_W:0] partial;
  logic [DEN_W:0] difference;
  logic fits;

  // restoring step, one quotient bit a clock
  assign partial = {o_remainder, o_quotient[NUM_W-1]};
  assign difference = partial - {1'b0, divisor_r};
  assign fits = !difference[DEN_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      o_done  <= 1'b0;
      count_r <= '0;
    end else begin
      o_done <= 1'b0;
      if (i_start && !busy_r) begin
        busy_r  <= 1'b1;
        count_r <= COUNT_W'(NUM_W);
      end else if (busy_r) begin
        count_r <= count_r - 1'b1;
        if (count_r == COUNT_W'(1)) begin
          busy_r <= 1'b0;
          o_done <= 1'b1;
        end
      end
    end
  end

  // A zero divisor gives an all-ones quotient, because every step fits, and
  // the flag tells it apart.
  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      divisor_r <= i_divisor;
      o_quotient <= i_dividend;
      o_remainder <= '0;
      o_div_by_zero <= i_divisor == '0;
    end else if (busy_r) begin
      o_quotient  <= {o_quotient[NUM_W-2:0], fits};
      o_remainder <= fits ? difference[DEN_W-1:0] : partial[DEN_W-1:0];
    end
  end

  assign o_busy = busy_r;

`ifndef SYNTHESIS
  no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  done_ends_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_busy);
`endif

endmodule
