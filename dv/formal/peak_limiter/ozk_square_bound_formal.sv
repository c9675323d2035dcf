module ozk_square_bound_formal
  import ozk_pkg::*;
(
    input  logic                   i_clk,
    input  sample_t                i_sample,
    input  mag_t                   i_bound,
    output logic    [2*SAMPLE_W:0] o_sample_square,
    output logic    [2*SAMPLE_W:0] o_bound_square
);

  localparam int WIDE_W = SAMPLE_W + 2;
  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int POWER_W = SQUARE_W + 1;

  logic signed [WIDE_W-1:0] sample_wide;
  logic signed [WIDE_W-1:0] bound_wide;
  logic within_bound;
  logic square_bound;

  assign sample_wide = WIDE_W'(i_sample);
  assign bound_wide = WIDE_W'(signed'({1'b0, i_bound}));
  assign within_bound = sample_wide <= bound_wide && sample_wide >= -bound_wide;

  assign o_sample_square = POWER_W'(SQUARE_W'(i_sample) * SQUARE_W'(i_sample));
  assign o_bound_square = POWER_W'(i_bound) * POWER_W'(i_bound);
  assign square_bound = !within_bound || o_sample_square <= o_bound_square;

  // verilog_format: off
`ifdef ASSUME_SQUARE_BOUND
  always_comb assume (square_bound);
`elsif FORMAL
  always_comb a_square_bound : assert (square_bound);
`else
  a_square_bound :
  assert property (@(posedge i_clk) square_bound);
`endif
  // verilog_format: on

endmodule
