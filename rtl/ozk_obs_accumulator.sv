module ozk_obs_accumulator #(
    parameter int TERMS  = 2,
    parameter int TERM_W = 33,
    parameter int SUM_W  = 48
) (
    input logic i_clk,

    input logic i_clear,
    input logic signed [TERMS-1:0][TERM_W-1:0] i_term,

    output logic signed [SUM_W-1:0] o_sum
);

  localparam int LOW_W = 32;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int CARRY_W = $clog2(TERMS + 1);

  // The low words of the terms are added to a 32-bit low sum and their carries
  // enter the high word one clock later, so o_sum is complete two clocks after
  // the last term. A term that is not used must be driven as zero.
  logic [LOW_W-1:0] low_r;
  logic [CARRY_W-1:0] carry_r;
  logic signed [HIGH_W-1:0] upper_r;
  logic signed [HIGH_W-1:0] high_r;
  logic [LOW_W+CARRY_W-1:0] low_sum;
  logic signed [HIGH_W-1:0] upper_sum;

  always_comb begin
    low_sum   = (LOW_W + CARRY_W)'(low_r);
    upper_sum = '0;
    for (int index = 0; index < TERMS; index++) begin
      low_sum += (LOW_W + CARRY_W)'(i_term[index][LOW_W-1:0]);
      upper_sum += HIGH_W'($signed(i_term[index]) >>> LOW_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      low_r   <= '0;
      carry_r <= '0;
      upper_r <= '0;
      high_r  <= '0;
    end else begin
      low_r   <= low_sum[LOW_W-1:0];
      carry_r <= low_sum[LOW_W+:CARRY_W];
      upper_r <= upper_sum;
      high_r  <= high_r + upper_r + HIGH_W'(carry_r);
    end
  end

  assign o_sum = {high_r, low_r};

endmodule
