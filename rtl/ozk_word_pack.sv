module ozk_word_pack #(
    parameter int SAMPLE_BITS = 16
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_valid,
    input  logic [                                        1:0] i_position,
    input  logic [                          4*SAMPLE_BITS-1:0] i_pair,
    output logic [ozk_pkg::CAP_WORD_SAMPLES*2*SAMPLE_BITS-1:0] o_word,
    output logic                                               o_word_valid
);

  localparam int PAIR_BITS = 4 * SAMPLE_BITS;
  localparam int PAIRS = ozk_pkg::CAP_WORD_SAMPLES / 2;

  logic [PAIRS-2:0][PAIR_BITS-1:0] head_r;
  logic [PAIRS-1:0][PAIR_BITS-1:0] word_r;
  logic word_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= i_valid && i_position == 2'(PAIRS - 1);
    end
  end

  // the last pair of a word goes straight into the word register
  always_ff @(posedge i_clk) begin
    if (i_valid && i_position != 2'(PAIRS - 1)) begin
      head_r[i_position] <= i_pair;
    end
    if (i_valid && i_position == 2'(PAIRS - 1)) begin
      word_r <= {i_pair, head_r};
    end
  end

  assign o_word = word_r;
  assign o_word_valid = word_valid_r;

endmodule
