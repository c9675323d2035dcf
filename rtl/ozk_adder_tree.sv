module ozk_adder_tree #(
    parameter int TERMS  = 13,
    parameter int IN_W   = 33,
    parameter int LEVELS = 4
) (
    input  logic                          i_clk,
    input  logic signed [       IN_W-1:0] i_terms[TERMS],
    output logic signed [IN_W+LEVELS-1:0] o_sum
);

  localparam int SUM_W = IN_W + LEVELS;
  localparam int CSA_LEVELS = 5;
  localparam int LOW_W = (SUM_W + 1) / 2;
  localparam int HIGH_W = SUM_W - LOW_W;

  typedef logic [SUM_W-1:0] row_t;
  typedef logic [TERMS-1:0][SUM_W-1:0] rows_t;

  function automatic int rows_after(int rows);
    return (rows <= 2) ? rows : 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int rows_at(int level);
    int rows;
    rows = TERMS;
    for (int step = 0; step < level; step++) rows = rows_after(rows);
    return rows;
  endfunction

  function automatic row_t majority(row_t a, row_t b, row_t c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // one carry-save level, rows past the count stay zero
  // Sums wrap modulo 2^SUM_W, which is exact because the true sum fits SUM_W.
  function automatic rows_t compress(rows_t rows, int count);
    rows_t result;
    int groups;
    result = '0;
    groups = (count <= 2) ? 0 : count / 3;
    for (int group = 0; group < groups; group++) begin
      row_t a;
      row_t b;
      row_t c;
      a = rows[3*group];
      b = rows[3*group+1];
      c = rows[3*group+2];
      result[2*group] = a ^ b ^ c;
      result[2*group+1] = majority(a, b, c) << 1;
    end
    for (int pass = 3 * groups; pass < count; pass++) result[2*groups+pass-3*groups] = rows[pass];
    return result;
  endfunction

  if (LEVELS != 4) begin : g_levels_check
    $error("adder tree is built for four stages");
  end
  if (TERMS < 2 || rows_at(CSA_LEVELS) > 2) begin : g_terms_check
    $error("adder tree needs two to thirteen terms");
  end

  // two carry-save levels in each of the first two stages
  localparam int ROWS1 = rows_at(1);
  localparam int ROWS2 = rows_at(2);
  localparam int ROWS3 = rows_at(3);
  localparam int ROWS4 = rows_at(4);

  rows_t input_rows;
  logic [ROWS1-1:0][SUM_W-1:0] level1;
  logic [ROWS2-1:0][SUM_W-1:0] level2_r;
  logic [ROWS3-1:0][SUM_W-1:0] level3;
  logic [ROWS4-1:0][SUM_W-1:0] level4_r;
  logic [1:0][SUM_W-1:0] level5;

  always_comb begin
    for (int term = 0; term < TERMS; term++) input_rows[term] = row_t'(SUM_W'(i_terms[term]));
  end

  assign level1 = (ROWS1 * SUM_W)'(compress(input_rows, TERMS));
  assign level3 = (ROWS3 * SUM_W)'(compress(rows_t'(level2_r), ROWS2));
  assign level5 = (2 * SUM_W)'(compress(rows_t'(level4_r), ROWS4));

  always_ff @(posedge i_clk) begin
    level2_r <= (ROWS2 * SUM_W)'(compress(rows_t'(level1), ROWS1));
    level4_r <= (ROWS4 * SUM_W)'(compress(rows_t'(level3), ROWS3));
  end

  // fifth level and the low half of the final add, then the high half
  row_t sum_row;
  row_t carry_row;
  logic [LOW_W:0] low_sum;
  logic [LOW_W-1:0] low_r;
  logic low_carry_r;
  logic [HIGH_W-1:0] sum_high_r;
  logic [HIGH_W-1:0] carry_high_r;

  assign sum_row   = level5[0];
  assign carry_row = level5[1];
  assign low_sum   = (LOW_W + 1)'(sum_row[LOW_W-1:0]) + (LOW_W + 1)'(carry_row[LOW_W-1:0]);

  always_ff @(posedge i_clk) begin
    low_r        <= low_sum[LOW_W-1:0];
    low_carry_r  <= low_sum[LOW_W];
    sum_high_r   <= sum_row[SUM_W-1:LOW_W];
    carry_high_r <= carry_row[SUM_W-1:LOW_W];
  end

  always_ff @(posedge i_clk) begin
    o_sum <= {sum_high_r + carry_high_r + HIGH_W'(low_carry_r), low_r};
  end

endmodule
