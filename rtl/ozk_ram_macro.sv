module ozk_ram_macro #(
    parameter int MACRO_DEPTH = 256,
    parameter int MACRO_WIDTH = 32
) (
    input  logic                           i_clk,
    input  logic                           i_en,
    input  logic                           i_we,
    input  logic [$clog2(MACRO_DEPTH)-1:0] i_addr,
    input  logic [        MACRO_WIDTH-1:0] i_wdata,
    output logic [        MACRO_WIDTH-1:0] o_rdata
);

  // asap7 fakeram shapes
  if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_ram (
        .clk   (i_clk),
        .ce_in (i_en),
        .we_in (i_we),
        .addr_in(i_addr),
        .wd_in (i_wdata),
        .rd_out(o_rdata)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_256x34
    fakeram7_256x34 u_ram (
        .clk   (i_clk),
        .ce_in (i_en),
        .we_in (i_we),
        .addr_in(i_addr),
        .wd_in (i_wdata),
        .rd_out(o_rdata)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_ram (
        .clk   (i_clk),
        .ce_in (i_en),
        .we_in (i_we),
        .addr_in(i_addr),
        .wd_in (i_wdata),
        .rd_out(o_rdata)
    );
  end else if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39) begin : g_2048x39
    fakeram7_2048x39 u_ram (
        .clk   (i_clk),
        .ce_in (i_en),
        .we_in (i_we),
        .addr_in(i_addr),
        .wd_in (i_wdata),
        .rd_out(o_rdata)
    );
  end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
    fakeram7_128x64 u_ram (
        .clk   (i_clk),
        .ce_in (i_en),
        .we_in (i_we),
        .addr_in(i_addr),
        .wd_in (i_wdata),
        .rd_out(o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_64x256
    fakeram7_64x256 u_ram (
        .clk   (i_clk),
        .ce_in (i_en),
        .we_in (i_we),
        .addr_in(i_addr),
        .wd_in (i_wdata),
        .rd_out(o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 28) begin : g_64x28
    fakeram7_64x28 u_ram (
        .clk   (i_clk),
        .ce_in (i_en),
        .we_in (i_we),
        .addr_in(i_addr),
        .wd_in (i_wdata),
        .rd_out(o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 25) begin : g_64x25
    fakeram7_64x25 u_ram (
        .clk   (i_clk),
        .ce_in (i_en),
        .we_in (i_we),
        .addr_in(i_addr),
        .wd_in (i_wdata),
        .rd_out(o_rdata)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 21) begin : g_64x21
    fakeram7_64x21 u_ram (
        .clk   (i_clk),
        .ce_in (i_en),
        .we_in (i_we),
        .addr_in(i_addr),
        .wd_in (i_wdata),
        .rd_out(o_rdata)
    );
  end else begin : g_no_shape
    $error("ozk_ram_macro: no fakeram7 macro of this shape");
  end

endmodule
