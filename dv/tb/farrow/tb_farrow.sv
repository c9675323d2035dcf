`include "farrow_cases.vh"

module tb_farrow;
  import ozk_farrow_pkg::*;

  localparam int IN_W = 17;
  localparam int OUT_W = 18;
  localparam int LOADS = `FARROW_LOADS;
  localparam int WINDOWS = `FARROW_WINDOWS;
  localparam int RECORD_W = 320;
  localparam int PAIR_BITS = 4 * OUT_W;
  localparam int WINDOW_BITS = 2 * (FARROW_TAPS + 1) * IN_W;
  localparam int NO_POSITION = 15;
  localparam int READY_LIMIT = 200;

  // The filter output is five clocks behind its window, so every window is
  // held for eight clocks and the output read at the end.
  localparam int HOLD = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #1 clk = ~clk;

  logic load;
  logic fine;
  logic [15:0] frac;
  logic ready;
  logic signed [FARROW_TAPS:0][1:0][IN_W-1:0] window;
  logic signed [1:0][1:0][OUT_W-1:0] pair;

  ozk_farrow #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_load  (load),
      .i_fine  (fine),
      .i_frac  (frac),
      .o_ready (ready),
      .i_window(window),
      .o_pair  (pair)
  );

  // each file ends in an all-ones word, to catch a short or stale file
  logic [23:0] loads[LOADS+1];
  logic [RECORD_W-1:0] records[LOADS*WINDOWS+1];

  int impulses = 0;
  int randoms = 0;
  int worked = 0;
  int worked_bad = 0;
  int slowest = 0;

  task automatic check_window(int number, int index);
    logic [RECORD_W-1:0] entry;
    logic [PAIR_BITS-1:0] expected;
    int position;
    logic signed [OUT_W-1:0] got;
    logic signed [OUT_W-1:0] want;
    string mode;
    entry = records[number*WINDOWS+index];
    position = int'(entry[PAIR_BITS+WINDOW_BITS+:4]);
    expected = entry[PAIR_BITS-1:0];
    window = entry[PAIR_BITS+:WINDOW_BITS];
    repeat (HOLD) @(negedge clk);
    if (pair !== expected || !ready) begin
      if (errors < 8) begin
        mode = fine ? "fine" : "coarse";
        $display("  frac %0d %s, window %0d, ready %b", frac, mode, index, ready);
        for (int lane = 0; lane < 2; lane++) begin
          for (int part = 0; part < 2; part++) begin
            got  = pair[lane][part];
            want = expected[(2*lane+part)*OUT_W+:OUT_W];
            if (got == want) continue;
            if (position == NO_POSITION) begin
              $display("    random window, lane %0d part %0d: got %0d, expected %0d", lane, part,
                       got, want);
            end else begin
              $display(
                  "    impulse at %0d, lane %0d part %0d, tap offset %0d: got %0d, expected %0d",
                  position, lane, part, position - lane + FARROW_FIRST_OFFSET, got, want);
            end
          end
        end
      end
      errors++;
      if (loads[number][17]) worked_bad++;
    end
    if (position == NO_POSITION) randoms++;
    else impulses++;
  endtask

  task automatic run_load(int number);
    int clocks = 0;
    load = 1'b1;
    fine = loads[number][16];
    frac = loads[number][15:0];
    @(negedge clk);
    load = 1'b0;
    if (ready !== 1'b0) begin
      $display("  frac %0d: o_ready still high after the load", frac);
      errors++;
    end
    while (ready !== 1'b1) begin
      @(negedge clk);
      clocks++;
      if (clocks > READY_LIMIT) begin
        $display("FAIL farrow_unit: no o_ready within %0d clocks of load %0d", READY_LIMIT, number);
        $fatal(1);
      end
    end
    if (clocks > slowest) slowest = clocks;
    for (int index = 0; index < WINDOWS; index++) check_window(number, index);
    if (loads[number][17]) worked++;
  endtask

  initial begin
    $readmemh("farrow_loads.hex", loads);
    $readmemh("farrow_windows.hex", records);
    if (loads[LOADS] !== '1 || records[LOADS*WINDOWS] !== '1) begin
      $display("FAIL farrow_unit: case files do not match farrow_cases.vh");
      $fatal(1);
    end
    load   = 1'b0;
    fine   = 1'b0;
    frac   = '0;
    window = '0;
    repeat (4) @(negedge clk);
    if (ready !== 1'b0) begin
      $display("  o_ready is %b in reset", ready);
      errors++;
    end
    rst_n = 1'b1;
    @(negedge clk);

    for (int number = 0; number < LOADS; number++) run_load(number);

    if (worked != 2 || worked_bad != 0) begin
      $display("  worked example f = 19661: %0d loads, %0d wrong windows", worked, worked_bad);
      errors++;
    end
    if (errors == 0) begin
      $display(
          "PASS farrow_unit: %0d loads in fine and coarse mode, every tap exact on %0d impulse windows and %0d random windows, the worked example f = 19661 included, o_ready at most %0d clocks after the load",
          LOADS, impulses, randoms, slowest);
    end else begin
      $display("FAIL farrow_unit: %0d errors over %0d loads", errors, LOADS);
      $fatal(1);
    end
    $finish;
  end

endmodule
