module ozk_lut_branch
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input branch_cfg_t i_cfg,
    input sel_e i_tag,
    input iq_t i_x[TAP_SAMPLES],
    input mag_t i_mag[TAP_SAMPLES],

    input logic i_wr_en,
    input logic i_wr_bank,
    input logic [NODE_W-1:0] i_wr_node,
    input lut_entry_t i_wr_data,

    input logic i_rd_bank,
    input logic [NODE_W-1:0] i_rd_node,
    output lut_entry_t o_rd_data,

    output logic signed [PRODUCT_W-1:0] o_product_i[2],
    output logic signed [PRODUCT_W-1:0] o_product_q[2]
);

  localparam int LANES = 2;
  localparam int BANKS = 2;
  localparam int HALF_NODES = LUT_NODES / 2;
  localparam int ADDR_W = NODE_W - 1;
  localparam int INDEX_W = MAG_W - LUT_FRAC_W;
  localparam int LAST_NODE = LUT_NODES - 1;
  localparam int DIFFERENCE_W = LUT_W + 1;
  localparam int WEIGHTED_W = DIFFERENCE_W + LUT_FRAC_W + 1;
  localparam int FULL_PRODUCT_W = 2 * SAMPLE_W;
  localparam int TAP_INDEX_W = TAP_W + 1;

  typedef struct packed {
    logic [ADDR_W-1:0] even_addr;
    logic [ADDR_W-1:0] odd_addr;
    logic odd_first;
    logic [LUT_FRAC_W-1:0] fraction;
  } address_t;

  typedef logic signed [DIFFERENCE_W-1:0] difference_t;
  typedef logic signed [WEIGHTED_W-1:0] weighted_t;
  typedef logic signed [FULL_PRODUCT_W-1:0] full_product_t;

  // node storage, even and odd nodes apart so both neighbours read in one clock
  lut_entry_t even_r[BANKS][HALF_NODES];
  lut_entry_t odd_r [BANKS][HALF_NODES];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      if (i_wr_node[0]) odd_r[i_wr_bank][i_wr_node[NODE_W-1:1]] <= i_wr_data;
      else even_r[i_wr_bank][i_wr_node[NODE_W-1:1]] <= i_wr_data;
    end
  end

  assign o_rd_data = i_rd_node[0] ? odd_r[i_rd_bank][i_rd_node[NODE_W-1:1]]
                                  : even_r[i_rd_bank][i_rd_node[NODE_W-1:1]];

  // tap select and node address
  function automatic address_t node_address(mag_t magnitude);
    logic [INDEX_W-1:0] index;
    logic [LUT_FRAC_W-1:0] fraction;
    logic [NODE_W-1:0] node;
    address_t address;
    index    = magnitude[MAG_W-1:LUT_FRAC_W];
    fraction = magnitude[LUT_FRAC_W-1:0];
    if (index >= INDEX_W'(LAST_NODE)) begin
      node     = NODE_W'(LAST_NODE);
      fraction = '0;
    end else begin
      node = index[NODE_W-1:0];
    end
    // node 63 has no right neighbour, so its even address wraps and is read with zero weight
    address.odd_addr  = node[NODE_W-1:1];
    address.even_addr = node[NODE_W-1:1] + ADDR_W'(node[0]);
    address.odd_first = node[0];
    address.fraction  = fraction;
    return address;
  endfunction

  // a delay plus lag past the window is held at the deepest tap
  logic [TAP_INDEX_W-1:0] x_tap;
  logic [TAP_INDEX_W-1:0] tap_sum;
  logic [TAP_INDEX_W-1:0] mag_tap;

  assign x_tap   = TAP_INDEX_W'(i_cfg.delay);
  assign tap_sum = TAP_INDEX_W'(i_cfg.delay) + TAP_INDEX_W'(i_cfg.lag);
  assign mag_tap = (tap_sum > TAP_INDEX_W'(MAX_TAP)) ? TAP_INDEX_W'(MAX_TAP) : tap_sum;

  // the window is padded with zeros to the full index range
  localparam int PADDED = 2 ** TAP_INDEX_W;

  iq_t  x_padded  [PADDED];
  mag_t mag_padded[PADDED];

  always_comb begin
    for (int k = 0; k < PADDED; k++) begin
      x_padded[k]   = (k < TAP_SAMPLES) ? i_x[k] : '0;
      mag_padded[k] = (k < TAP_SAMPLES) ? i_mag[k] : '0;
    end
  end

  // lane 1 is sample n, lane 0 sits one sample deeper in the window
  iq_t      x_r      [LANES];
  address_t address_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      x_r[lane]       <= x_padded[x_tap+TAP_INDEX_W'(1-lane)];
      address_r[lane] <= node_address(mag_padded[mag_tap+TAP_INDEX_W'(1-lane)]);
    end
  end

  // node read, the pair's own tag picks the bank
  logic read_bank;
  lut_entry_t node_a_r[LANES];
  lut_entry_t node_b_r[LANES];
  logic [LUT_FRAC_W-1:0] fraction_r[LANES];
  iq_t x_read_r[LANES];

  assign read_bank = (i_tag == SEL_BANK1);

  lut_entry_t even_value[LANES];
  lut_entry_t odd_value [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      even_value[lane] = even_r[read_bank][address_r[lane].even_addr];
      odd_value[lane]  = odd_r[read_bank][address_r[lane].odd_addr];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      node_a_r[lane]   <= address_r[lane].odd_first ? odd_value[lane] : even_value[lane];
      node_b_r[lane]   <= address_r[lane].odd_first ? even_value[lane] : odd_value[lane];
      fraction_r[lane] <= address_r[lane].fraction;
      x_read_r[lane]   <= x_r[lane];
    end
  end

  // node step b - a, one bit wider than a node
  lut_entry_t base_r[LANES];
  difference_t step_i_r[LANES];
  difference_t step_q_r[LANES];
  logic [LUT_FRAC_W-1:0] fraction_step_r[LANES];
  iq_t x_step_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      base_r[lane]          <= node_a_r[lane];
      step_i_r[lane]        <= difference_t'(node_b_r[lane].i) - difference_t'(node_a_r[lane].i);
      step_q_r[lane]        <= difference_t'(node_b_r[lane].q) - difference_t'(node_a_r[lane].q);
      fraction_step_r[lane] <= fraction_r[lane];
      x_step_r[lane]        <= x_read_r[lane];
    end
  end

  // interpolation as (512 a + (b - a) f) >> 9
  // The 512 a term only adds one row to the 17x10 product, so the stage stays
  // below one 16x16 multiply. The result lies between a and b and fits a node.
  function automatic lut_value_t interpolate(lut_value_t base, difference_t step,
                                             logic [LUT_FRAC_W-1:0] fraction);
    weighted_t sum;
    sum = (weighted_t'(base) <<< LUT_FRAC_W) + step * $signed({1'b0, fraction});
    return lut_value_t'(sum >>> LUT_FRAC_W);
  endfunction

  lut_entry_t gain_r[LANES];
  iq_t x_gain_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      gain_r[lane] <= '{
          i: interpolate(base_r[lane].i, step_i_r[lane], fraction_step_r[lane]),
          q: interpolate(base_r[lane].q, step_q_r[lane], fraction_step_r[lane])
      };
      x_gain_r[lane] <= x_step_r[lane];
    end
  end

  // complex multiply x * L
  full_product_t ii_r[LANES];
  full_product_t qq_r[LANES];
  full_product_t iq_r[LANES];
  full_product_t qi_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      ii_r[lane] <= x_gain_r[lane].i * gain_r[lane].i;
      qq_r[lane] <= x_gain_r[lane].q * gain_r[lane].q;
      iq_r[lane] <= x_gain_r[lane].i * gain_r[lane].q;
      qi_r[lane] <= x_gain_r[lane].q * gain_r[lane].i;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_product_i[lane] <= PRODUCT_W'(ii_r[lane]) - PRODUCT_W'(qq_r[lane]);
      o_product_q[lane] <= PRODUCT_W'(iq_r[lane]) + PRODUCT_W'(qi_r[lane]);
    end
  end

`ifndef SYNTHESIS
  a_no_write_to_read_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en && i_tag != SEL_BYPASS |-> i_wr_bank != read_bank);
`endif

endmodule
