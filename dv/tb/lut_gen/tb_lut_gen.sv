`include "lut_cases.vh"

module tb_lut_gen;
  import ozk_pkg::*;

  localparam int BRANCHES = `TB_BRANCHES;
  localparam int ENTRIES = BRANCHES * LUT_NODES;
  localparam int THETA_BASE = COEFFS;
  localparam int EXPECT_BASE = 2 * COEFFS;
  localparam int CASE_WORDS = EXPECT_BASE + ENTRIES + 1;
  localparam int WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic start;
  logic bank;
  coeff_map_t [COEFFS-1:0] coeff_map;
  logic busy;
  logic done;
  logic [15:0] sat_count;
  logic rd_req;
  logic [COEFF_W-1:0] rd_index;
  logic rd_gnt;
  logic rd_valid;
  cfp32_t rd_data;
  lut_write_t lut_wr;

  ozk_lut_gen #(
      .BRANCHES(BRANCHES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_bank          (bank),
      .i_coeff_map     (coeff_map),
      .o_busy          (busy),
      .o_done          (done),
      .o_sat_count     (sat_count),
      .o_theta_rd_req  (rd_req),
      .o_theta_rd_index(rd_index),
      .i_theta_rd_gnt  (rd_gnt),
      .i_theta_rd_valid(rd_valid),
      .i_theta_rd_data (rd_data),
      .o_lut_wr        (lut_wr)
  );

  logic [63:0] case_words[CASE_WORDS];
  logic pending;
  int delay;
  logic [COEFF_W-1:0] pending_index;
  int seen;
  int bad;
  int bank_bad;
  logic clear;

  // theta store with random grants and read latency
  always @(posedge clk) begin
    rd_valid <= 1'b0;
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (pending) begin
      if (delay == 0) begin
        rd_valid <= 1'b1;
        rd_data  <= case_words[THETA_BASE+int'(pending_index)];
        pending  <= 1'b0;
      end else begin
        delay <= delay - 1;
      end
    end else if (rd_req && rd_gnt) begin
      pending <= 1'b1;
      pending_index <= rd_index;
      delay <= $urandom % 4;
    end
  end

  always @(negedge clk) rd_gnt = ($urandom % 3) != 0;

  // writes in branch and node order against the NumPy values
  always @(posedge clk) begin
    if (clear) begin
      seen <= 0;
      bad <= 0;
      bank_bad <= 0;
    end else if (lut_wr.valid) begin
      if (seen >= ENTRIES ||
          {8'd0, 4'(lut_wr.branch), 2'd0, 6'(lut_wr.node), lut_wr.data} !==
          case_words[EXPECT_BASE+seen][51:0]) begin
        if (bad < 4 && seen < ENTRIES) begin
          $display("  entry %0d: got branch %0d node %0d %h, expected %h", seen, lut_wr.branch,
                   lut_wr.node, lut_wr.data, case_words[EXPECT_BASE+seen][31:0]);
        end
        bad <= bad + 1;
      end
      if (lut_wr.bank != bank) bank_bad <= bank_bad + 1;
      seen <= seen + 1;
    end
  end

  int worst_clocks = 0;

  // with immediate set the start is driven on the current falling edge
  task automatic run_case(int number, bit immediate = 1'b0);
    int start_cycle;
    int clocks;
    $readmemh($sformatf("lut_case_%0d.hex", number), case_words);
    for (int j = 0; j < COEFFS; j++) coeff_map[j] = coeff_map_t'(case_words[j][7:0]);
    bank = 1'(number);
    if (!immediate) begin
      clear = 1'b1;
      @(negedge clk);
    end
    clear = 1'b0;
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    while (!done) begin
      @(negedge clk);
      if (cycle - start_cycle > WATCHDOG) begin
        $display("FAIL lut_gen_unit: watchdog in case %0d", number);
        $fatal(1);
      end
    end
    clocks = cycle - start_cycle;
    if (clocks > worst_clocks) worst_clocks = clocks;
    @(negedge clk);
    if (seen != ENTRIES || bad != 0 || bank_bad != 0 || busy ||
        sat_count != 16'(case_words[CASE_WORDS-1])) begin
      $display("  case %0d: %0d writes, %0d wrong, %0d wrong bank, saturated %0d expected %0d",
               number, seen, bad, bank_bad, sat_count, case_words[CASE_WORDS-1]);
      errors++;
    end else begin
      $display("  case %0d: %0d entries exact, %0d saturated, %0d clocks", number, seen, sat_count,
               clocks);
    end
  endtask

  initial begin
    start = 1'b0;
    clear = 1'b1;
    repeat (4) @(negedge clk);
    if ($isunknown({busy, done, rd_req, lut_wr.valid, sat_count})) begin
      $display("  control outputs unknown in reset: busy %b done %b rd_req %b wr %b sat %h", busy,
               done, rd_req, lut_wr.valid, sat_count);
      errors++;
    end
    rst_n = 1'b1;
    for (int number = 0; number < `LUT_CASES; number++) run_case(number);

    // reset in mid-run, then a start on the first clock out of reset
    $readmemh("lut_case_0.hex", case_words);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (700) @(negedge clk);
    clear = 1'b1;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (busy || done || lut_wr.valid || rd_req) begin
      $display("  generator outputs active in reset");
      errors++;
    end
    rst_n = 1'b1;
    run_case(0, 1'b1);
    if (errors == 0) begin
      $display(
          "PASS lut_gen_unit: BRANCHES %0d, %0d cases and a mid-run reset bit-exact with the NumPy FP32 Horner model, worst %0d clocks",
          BRANCHES, `LUT_CASES, worst_clocks);
    end else begin
      $display("FAIL lut_gen_unit: BRANCHES %0d, %0d failing cases", BRANCHES, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
