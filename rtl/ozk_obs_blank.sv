module ozk_obs_blank
  import ozk_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic      [31:0] i_threshold,
    input  logic             i_valid,
    input  orx_pair_t        i_pair,
    input  logic             i_rep_first,
    output logic             o_blanked
);

  localparam int BLOCK_PAIRS = 128;
  localparam int BLOCK_LOG2 = 8;
  localparam int COUNT_W = $clog2(BLOCK_PAIRS);
  localparam int SQUARE_W = 2 * ORX_W - 1;
  localparam int PAIR_POWER_W = SQUARE_W + 2;
  localparam int ENERGY_W = PAIR_POWER_W + COUNT_W;
  localparam int LOW_W = 32;
  localparam int HIGH_W = ENERGY_W - LOW_W;

  logic [COUNT_W-1:0] count_r;
  logic [3:0][SQUARE_W-1:0] square_r;
  logic [PAIR_POWER_W-1:0] power_r;
  logic [LOW_W:0] low_next;
  logic [LOW_W-1:0] low_r;
  logic carry_r;
  logic [HIGH_W-1:0] high_r;
  logic [ENERGY_W-1:0] energy;
  logic restart;
  logic [1:0] valid_r;
  logic [1:0] first_r;
  logic [2:0] end_r;

  // squares, pair power, block energy
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      square_r[2*lane]   <= SQUARE_W'(i_pair[lane].i * i_pair[lane].i);
      square_r[2*lane+1] <= SQUARE_W'(i_pair[lane].q * i_pair[lane].q);
    end
    power_r <= PAIR_POWER_W'(square_r[0]) + PAIR_POWER_W'(square_r[1]) + PAIR_POWER_W'(square_r[2])
        + PAIR_POWER_W'(square_r[3]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      valid_r <= '0;
      first_r <= '0;
      end_r   <= '0;
    end else begin
      if (i_valid) begin
        count_r <= i_rep_first ? COUNT_W'(1) : count_r + COUNT_W'(1);
      end
      valid_r <= {valid_r[0], i_valid};
      first_r <= {first_r[0], i_rep_first};
      end_r   <= {end_r[1:0], i_valid && !i_rep_first && count_r == COUNT_W'(BLOCK_PAIRS - 1)};
    end
  end

  // Block energy as 32 low bits and an upper word that takes their carry one
  // clock later. The finished energy of a block is read on the clock that
  // restarts the sum.
  assign restart  = first_r[1] || end_r[2];
  assign low_next = {1'b0, restart ? '0 : low_r} + (LOW_W + 1)'(power_r);
  assign energy   = {high_r + HIGH_W'(carry_r), low_r};

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      low_r   <= low_next[LOW_W-1:0];
      carry_r <= low_next[LOW_W];
      high_r  <= restart ? '0 : high_r + HIGH_W'(carry_r);
    end else begin
      carry_r <= 1'b0;
      high_r  <= high_r + HIGH_W'(carry_r);
    end
  end

  // the mean power of a block is its energy over 256 samples
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || valid_r[1] && first_r[1]) begin
      o_blanked <= 1'b0;
    end else if (end_r[2] && energy >> BLOCK_LOG2 < ENERGY_W'(i_threshold)) begin
      o_blanked <= 1'b1;
    end
  end

endmodule
