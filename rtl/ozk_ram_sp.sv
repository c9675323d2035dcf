module ozk_ram_sp #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;

`ifdef SYNTHESIS
  localparam bit MACROS_ALLOWED = 1'b1;
`else
  localparam bit MACROS_ALLOWED = 1'b0;
`endif

  localparam bit USE_MACRO = MACROS_ALLOWED && DEPTH * WIDTH > FLOP_LIMIT_BITS;

  // macro shapes, widest first within each depth
  localparam int SHAPES = 9;
  localparam int SHAPE_DEPTH[SHAPES] = '{256, 256, 256, 2048, 128, 64, 64, 64, 64};
  localparam int SHAPE_WIDTH[SHAPES] = '{256, 34, 32, 39, 64, 256, 28, 25, 21};

  // tiling plan: whole columns of a main shape, the leftover width in a second
  // shape of the same depth, as many rows as the depth needs
  // Plans are scored in bits with each macro charged MACRO_COST_BITS for its
  // periphery, so a few large macros win over many small ones.
  localparam int MACRO_COST_BITS = 2048;

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int plan_bits(int tile_depth, int main_width, int rest_width);
    int main_cols, rest_cols;
    main_cols = WIDTH / main_width;
    rest_cols = ceil_div(WIDTH - main_cols * main_width, rest_width);
    return ceil_div(
        DEPTH, tile_depth
    ) * (tile_depth * (main_cols * main_width + rest_cols * rest_width) +
         MACRO_COST_BITS * (main_cols + rest_cols));
  endfunction

  function automatic int plan_macros(int tile_depth, int main_width, int rest_width);
    int main_cols, rest_cols;
    main_cols = WIDTH / main_width;
    rest_cols = ceil_div(WIDTH - main_cols * main_width, rest_width);
    return ceil_div(DEPTH, tile_depth) * (main_cols + rest_cols);
  endfunction

  function automatic int best_plan();
    int best, best_bits, best_macros, bits, macros;
    best = 0;
    best_bits = 0;
    best_macros = 0;
    for (int main = 0; main < SHAPES; main++) begin
      for (int rest = 0; rest < SHAPES; rest++) begin
        if (SHAPE_DEPTH[rest] == SHAPE_DEPTH[main] && SHAPE_WIDTH[rest] <= SHAPE_WIDTH[main]) begin
          bits   = plan_bits(SHAPE_DEPTH[main], SHAPE_WIDTH[main], SHAPE_WIDTH[rest]);
          macros = plan_macros(SHAPE_DEPTH[main], SHAPE_WIDTH[main], SHAPE_WIDTH[rest]);
          if (best_bits == 0 || bits < best_bits || (bits == best_bits && macros < best_macros)) begin
            best = main * SHAPES + rest;
            best_bits = bits;
            best_macros = macros;
          end
        end
      end
    end
    return best;
  endfunction

  if (!USE_MACRO) begin : g_model

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    localparam int PLAN = best_plan();
    localparam int MAIN = PLAN / SHAPES;
    localparam int REST = PLAN - MAIN * SHAPES;
    localparam int TILE_DEPTH = SHAPE_DEPTH[MAIN];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = ceil_div(DEPTH, TILE_DEPTH);
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int MAIN_W = SHAPE_WIDTH[MAIN];
    localparam int MAIN_COLS = WIDTH / MAIN_W;
    localparam int REST_W = SHAPE_WIDTH[REST];
    localparam int REST_BITS = WIDTH - MAIN_COLS * MAIN_W;
    localparam int REST_COLS = ceil_div(REST_BITS, REST_W);
    localparam int PAD_W = MAIN_COLS * MAIN_W + REST_COLS * REST_W;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] row_rdata[ROWS];
    logic [ROW_W-1:0] row_r;
    logic pending_r;
    logic [WIDTH-1:0] held_r;

    // address split
    if (DEPTH > TILE_DEPTH) begin : g_rows
      assign tile_addr = i_addr[TILE_ADDR_W-1:0];
      assign row = ROW_W'(i_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(i_addr);
      assign row = '0;
    end

    assign wdata_pad = PAD_W'(i_wdata);

    // tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = i_en && row == ROW_W'(r);

      for (genvar c = 0; c < MAIN_COLS; c++) begin : g_main
        ozk_ram_macro #(
            .MACRO_DEPTH(TILE_DEPTH),
            .MACRO_WIDTH(MAIN_W)
        ) u_tile (
            .i_clk  (i_clk),
            .i_en   (row_en),
            .i_we   (i_we),
            .i_addr (tile_addr),
            .i_wdata(wdata_pad[c*MAIN_W+:MAIN_W]),
            .o_rdata(row_rdata[r][c*MAIN_W+:MAIN_W])
        );
      end

      for (genvar c = 0; c < REST_COLS; c++) begin : g_rest
        ozk_ram_macro #(
            .MACRO_DEPTH(TILE_DEPTH),
            .MACRO_WIDTH(REST_W)
        ) u_tile (
            .i_clk  (i_clk),
            .i_en   (row_en),
            .i_we   (i_we),
            .i_addr (tile_addr),
            .i_wdata(wdata_pad[MAIN_COLS*MAIN_W+c*REST_W+:REST_W]),
            .o_rdata(row_rdata[r][MAIN_COLS*MAIN_W+c*REST_W+:REST_W])
        );
      end
    end

    // read hold
    // The macro output is not defined after a clock without an access, so the
    // word is kept in flops and selected until the next access.
    always_ff @(posedge i_clk) begin
      pending_r <= i_en;
      if (i_en) begin
        row_r <= row;
      end
      held_r <= o_rdata;
    end

    assign o_rdata = pending_r ? row_rdata[row_r][WIDTH-1:0] : held_r;

  end

endmodule
