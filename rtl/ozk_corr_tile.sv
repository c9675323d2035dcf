module ozk_corr_tile
  import ozk_pkg::*;
#(
    parameter int ACCUMULATOR_W = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_rhs,
    input logic [1:0] i_tile_row,
    input logic [1:0] i_tile_col,

    input logic                   i_valid,
    input logic                   i_first,
    input logic                   i_last,
    input iq_t       [COEFFS-1:0] i_column,
    input adapt_iq_t              i_r,

    output logic o_accumulate,
    output logic o_last_done,

    input  logic        [              2:0] i_read_row,
    input  logic        [              2:0] i_read_col,
    output logic signed [ACCUMULATOR_W-1:0] o_read_re,
    output logic signed [ACCUMULATOR_W-1:0] o_read_im
);

  localparam int SIZE = 8;
  localparam int RHS_COLS = COEFFS / SIZE;

  // operand buses
  // In the H^H r pass lane (a, b) takes column 8b + a against r, so the first
  // RHS_COLS lane columns carry the 18-bit r and own a row operand each.
  logic bus_valid_r;
  logic bus_first_r;
  logic bus_last_r;
  iq_t row_bus_r[SIZE];
  iq_t lane_row_r[SIZE][RHS_COLS];
  logic signed [ADAPT_W-1:0] col_bus_i_r[SIZE];
  logic signed [ADAPT_W-1:0] col_bus_q_r[SIZE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_valid_r <= 1'b0;
    end else begin
      bus_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    bus_first_r <= i_first;
    bus_last_r  <= i_last;
    for (int a = 0; a < SIZE; a++) begin
      row_bus_r[a] <= i_column[SIZE*i_tile_row+a];
      for (int b = 0; b < RHS_COLS; b++) begin
        lane_row_r[a][b] <= i_rhs ? i_column[SIZE*b+a] : i_column[SIZE*i_tile_row+a];
      end
    end
    for (int b = 0; b < SIZE; b++) begin
      if (i_rhs && b < RHS_COLS) begin
        col_bus_i_r[b] <= i_r.i;
        col_bus_q_r[b] <= i_r.q;
      end else begin
        col_bus_i_r[b] <= ADAPT_W'(i_column[SIZE*i_tile_col+b].i);
        col_bus_q_r[b] <= ADAPT_W'(i_column[SIZE*i_tile_col+b].q);
      end
    end
  end

  // lanes
  logic [SIZE-1:0][SIZE-1:0] accumulate;
  logic signed [ACCUMULATOR_W-1:0] acc_re[SIZE][SIZE];
  logic signed [ACCUMULATOR_W-1:0] acc_im[SIZE][SIZE];

  for (genvar a = 0; a < SIZE; a++) begin : g_row
    for (genvar b = 0; b < SIZE; b++) begin : g_col
      if (b < RHS_COLS) begin : g_wide
        ozk_corr_lane #(
            .B_W(ADAPT_W),
            .ACCUMULATOR_W(ACCUMULATOR_W)
        ) u_lane (
            .i_clk       (i_clk),
            .i_rst_n     (i_rst_n),
            .i_valid     (bus_valid_r),
            .i_first     (bus_first_r),
            .i_a         (lane_row_r[a][b]),
            .i_b_i       (col_bus_i_r[b]),
            .i_b_q       (col_bus_q_r[b]),
            .o_accumulate(accumulate[a][b]),
            .o_acc_re    (acc_re[a][b]),
            .o_acc_im    (acc_im[a][b])
        );
      end else begin : g_narrow
        ozk_corr_lane #(
            .B_W(SAMPLE_W),
            .ACCUMULATOR_W(ACCUMULATOR_W)
        ) u_lane (
            .i_clk       (i_clk),
            .i_rst_n     (i_rst_n),
            .i_valid     (bus_valid_r && !i_rhs),
            .i_first     (bus_first_r),
            .i_a         (row_bus_r[a]),
            .i_b_i       (col_bus_i_r[b][SAMPLE_W-1:0]),
            .i_b_q       (col_bus_q_r[b][SAMPLE_W-1:0]),
            .o_accumulate(accumulate[a][b]),
            .o_acc_re    (acc_re[a][b]),
            .o_acc_im    (acc_im[a][b])
        );
      end
    end
  end

  // pass end, the clock after the last accumulate
  logic [1:0] last_pipe_r;
  logic last_done_r;

  always_ff @(posedge i_clk) begin
    last_pipe_r <= {last_pipe_r[0], bus_last_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_done_r <= 1'b0;
    end else begin
      last_done_r <= accumulate[0][0] && last_pipe_r[1];
    end
  end

  assign o_accumulate = accumulate[0][0];
  assign o_last_done  = last_done_r;

  // readout, column then row
  logic [2:0] read_row_r;
  logic signed [ACCUMULATOR_W-1:0] pick_re_r[SIZE];
  logic signed [ACCUMULATOR_W-1:0] pick_im_r[SIZE];
  logic signed [ACCUMULATOR_W-1:0] read_re_r;
  logic signed [ACCUMULATOR_W-1:0] read_im_r;

  always_ff @(posedge i_clk) begin
    read_row_r <= i_read_row;
    for (int a = 0; a < SIZE; a++) begin
      pick_re_r[a] <= acc_re[a][i_read_col];
      pick_im_r[a] <= acc_im[a][i_read_col];
    end
    read_re_r <= pick_re_r[read_row_r];
    read_im_r <= pick_im_r[read_row_r];
  end

  assign o_read_re = read_re_r;
  assign o_read_im = read_im_r;

`ifndef SYNTHESIS
  // every lane of a pass accumulates on the same clocks
  for (genvar a = 0; a < SIZE; a++) begin : g_sva_row
    for (genvar b = 0; b < SIZE; b++) begin : g_sva_col
      if (b < RHS_COLS) begin : g_wide
        a_lanes_together :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            accumulate[a][b] == accumulate[0][0]);
      end else begin : g_narrow
        a_lanes_together :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            accumulate[a][b] == (accumulate[0][0] && !i_rhs));
      end
    end
  end
`endif

endmodule
