module ozk_obs_accumulator #(
    parameter int TERM_W = 36,
    parameter int SUM_W  = 48
) (
    input logic i_clk,

    input logic i_clear,
    input logic i_valid,
    input logic signed [TERM_W-1:0] i_term,

    output logic signed [SUM_W-1:0] o_sum
);

  localparam int LOW_W = 32;
  localparam int HIGH_W = SUM_W - LOW_W;

  // The low word adds 32 bits a clock and its carry enters the high word one
  // clock later, so o_sum is complete two clocks after the last term.
  logic [LOW_W-1:0] low_r;
  logic carry_r;
  logic signed [HIGH_W-1:0] upper_r;
  logic signed [HIGH_W-1:0] high_r;
  logic [LOW_W:0] low_sum;
  logic signed [TERM_W-1:0] term;

  assign term = i_valid ? i_term : '0;
  assign low_sum = {1'b0, low_r} + {1'b0, term[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      low_r   <= '0;
      carry_r <= 1'b0;
      upper_r <= '0;
      high_r  <= '0;
    end else begin
      low_r   <= low_sum[LOW_W-1:0];
      carry_r <= low_sum[LOW_W];
      upper_r <= HIGH_W'(term >>> LOW_W);
      high_r  <= high_r + upper_r + HIGH_W'(carry_r);
    end
  end

  assign o_sum = {high_r, low_r};

endmodule
