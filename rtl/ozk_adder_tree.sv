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
  localparam int LEAVES = 2 ** LEVELS;

  if (TERMS < 1 || TERMS > LEAVES) begin : g_terms_check
    $error("adder tree has more terms than leaves");
  end

  // level 0 holds the padded inputs, level l the registered sums after l adds
  logic signed [SUM_W-1:0] node[LEVELS+1][LEAVES];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < TERMS) begin : g_term
      assign node[0][leaf] = SUM_W'(i_terms[leaf]);
    end else begin : g_pad
      assign node[0][leaf] = '0;
    end
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    for (genvar pair = 0; pair < LEAVES >> level; pair++) begin : g_add
      always_ff @(posedge i_clk) begin
        node[level][pair] <= node[level-1][2*pair] + node[level-1][2*pair+1];
      end
    end
    for (genvar unused = LEAVES >> level; unused < LEAVES; unused++) begin : g_tie
      assign node[level][unused] = '0;
    end
  end

  assign o_sum = node[LEVELS][0];

endmodule
