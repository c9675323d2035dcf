module tb_ram_sp;

  localparam int OPS = 40000;

  logic clk = 1'b0;
  always #1 clk = !clk;

  // one array per tiling shape: full rows of two macro widths, and a ragged last row
  localparam int DEPTH_A = 1024;
  localparam int WIDTH_A = 288;
  localparam int DEPTH_B = 600;
  localparam int WIDTH_B = 64;

  logic en_a, we_a, en_b, we_b;
  logic [$clog2(DEPTH_A)-1:0] addr_a;
  logic [$clog2(DEPTH_B)-1:0] addr_b;
  logic [WIDTH_A-1:0] wdata_a, rdata_a;
  logic [WIDTH_B-1:0] wdata_b, rdata_b;

  ozk_ram_sp #(
      .DEPTH(DEPTH_A),
      .WIDTH(WIDTH_A)
  ) u_a (
      .i_clk  (clk),
      .i_en   (en_a),
      .i_we   (we_a),
      .i_addr (addr_a),
      .i_wdata(wdata_a),
      .o_rdata(rdata_a)
  );

  ozk_ram_sp #(
      .DEPTH(DEPTH_B),
      .WIDTH(WIDTH_B)
  ) u_b (
      .i_clk  (clk),
      .i_en   (en_b),
      .i_we   (we_b),
      .i_addr (addr_b),
      .i_wdata(wdata_b),
      .o_rdata(rdata_b)
  );

  logic [WIDTH_A-1:0] model_a[DEPTH_A];
  logic [WIDTH_B-1:0] model_b[DEPTH_B];
  bit written_a[DEPTH_A];
  bit written_b[DEPTH_B];
  logic [WIDTH_A-1:0] expect_a;
  logic [WIDTH_B-1:0] expect_b;
  bit known_a = 0, known_b = 0;
  int checks = 0, errors = 0;

  function automatic logic [WIDTH_A-1:0] random_a();
    logic [WIDTH_A-1:0] value;
    for (int b = 0; b < WIDTH_A; b += 32) value[b+:32] = $urandom;
    return value;
  endfunction

  initial begin
    en_a = 0;
    en_b = 0;
    we_a = 0;
    we_b = 0;
    addr_a = '0;
    addr_b = '0;
    wdata_a = '0;
    wdata_b = '0;
    for (int op = 0; op < OPS; op++) begin
      @(posedge clk);
      // read data of the previous enabled read, held through idle clocks
      if (known_a) begin
        checks++;
        if (rdata_a !== expect_a) errors++;
      end
      if (known_b) begin
        checks++;
        if (rdata_b !== expect_b) errors++;
      end
      if (en_a) begin
        known_a  = written_a[addr_a];
        expect_a = model_a[addr_a];
        if (we_a) begin
          model_a[addr_a]   = wdata_a;
          written_a[addr_a] = 1;
        end
      end
      if (en_b) begin
        known_b  = written_b[addr_b];
        expect_b = model_b[addr_b];
        if (we_b) begin
          model_b[addr_b]   = wdata_b;
          written_b[addr_b] = 1;
        end
      end
      en_a <= $urandom_range(0, 2) != 0;
      we_a <= op < OPS / 4 ? 1'b1 : $urandom_range(0, 2) == 0;
      addr_a <= $clog2(DEPTH_A)'($urandom_range(0, DEPTH_A - 1));
      wdata_a <= random_a();
      en_b <= $urandom_range(0, 2) != 0;
      we_b <= op < OPS / 4 ? 1'b1 : $urandom_range(0, 2) == 0;
      addr_b <= $clog2(DEPTH_B)'($urandom_range(0, DEPTH_B - 1));
      wdata_b <= {$urandom, $urandom};
    end
    if (errors != 0 || checks < OPS) begin
      $display("FAIL ram_sp: %0d of %0d read checks wrong", errors, checks);
      $fatal(1);
    end
    $display("PASS ram_sp: %0d read checks on 1024x288 and 600x64 macro tilings", checks);
    $finish;
  end

endmodule
