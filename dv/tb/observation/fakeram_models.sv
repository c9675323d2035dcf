module fakeram_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    output logic [WIDTH-1:0] rd_out,
    input logic [$clog2(DEPTH)-1:0] addr_in,
    input logic we_in,
    input logic [WIDTH-1:0] wd_in,
    input logic clk,
    input logic ce_in
);
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end else begin
      // the macro output is undefined after a clock without an access
      for (int b = 0; b < WIDTH; b += 32) rd_out[b+:32] <= $urandom;
    end
  end
endmodule

module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input logic [7:0] addr_in,
    input logic we_in,
    input logic [255:0] wd_in,
    input logic clk,
    input logic ce_in
);
  fakeram_model #(256, 256) u_model (.*);
endmodule

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input logic [7:0] addr_in,
    input logic we_in,
    input logic [31:0] wd_in,
    input logic clk,
    input logic ce_in
);
  fakeram_model #(256, 32) u_model (.*);
endmodule

module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input logic [6:0] addr_in,
    input logic we_in,
    input logic [63:0] wd_in,
    input logic clk,
    input logic ce_in
);
  fakeram_model #(128, 64) u_model (.*);
endmodule
