module ozk_tb_top
  import ozk_pkg::*;
  import ozk_plant_pkg::*;
  import ozk_tb_limiter_pkg::*;
  import ozk_tb_pkg::*;
;

`ifdef OZK_TB_SMALL
  `define OZK_TB_DUT ozk_dpd_small
  localparam int CHAINS = SMALL_CHAINS;
  localparam int BRANCHES = SMALL_BRANCHES;
  localparam int ORX_WIDTH = SMALL_ORX_WIDTH;
  localparam build_e BUILD = BUILD_SMALL;
`else
  `define OZK_TB_DUT ozk_dpd_macro
  localparam int CHAINS = MACRO_CHAINS;
  localparam int BRANCHES = MACRO_BRANCHES;
  localparam int ORX_WIDTH = MACRO_ORX_WIDTH;
  localparam build_e BUILD = BUILD_MACRO;
`endif

  // 307.2 MHz
  localparam real CLOCK_PERIOD_NS = 1000.0 / 307.2;

  // step and init gain registers are unsigned Q3.13
  localparam real STEP_ONE = 8192.0;
  localparam real GAIN_ONE = 262144.0;
  localparam int MARGIN_ONE = 4096;
  localparam real DIVERGE_PA_GAIN = 1.6;

  // Loading of 1e-5 keeps the pivot-ratio estimate of the unscaled test
  // basis near 5e5, below the default limit, at a cost of 1 dB of fit.
  localparam logic [31:0] SOLVER_LOADING = 32'h3727_C5AC;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  logic [CHAINS-1:0] tx_valid;
  logic [CHAINS-1:0] tx_slot;
  pair_t [CHAINS-1:0] tx_pair;
  logic [CHAINS-1:0] dac_valid;
  pair_t [CHAINS-1:0] dac_pair;
  logic orx_valid;
  logic [4*ORX_WIDTH-1:0] orx_pair;
  logic [1:0] plant_over;
  logic [1:0] inject_over;
  logic [1:0] orx_over;
  logic [1:0] orx_sel;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  initial clk = 1'b0;
  always #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // overrange can be forced on single ORx pairs
  initial inject_over = '0;
  assign orx_over = plant_over | inject_over;

  // device under test
  `OZK_TB_DUT u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tx_valid(tx_valid),
      .i_tx_slot(tx_slot),
      .i_tx_pair(tx_pair),
      .o_dac_valid(dac_valid),
      .o_dac_pair(dac_pair),
      .i_orx_valid(orx_valid),
      .i_orx_pair(orx_pair),
      .i_orx_over(orx_over),
      .o_orx_sel(orx_sel),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_irq(irq)
  );

  // bus, streams and plant
  ozk_tb_apb_master u_apb (
      .i_clk(clk),
      .i_cycle(cycle),
      .o_psel(psel),
      .o_penable(penable),
      .o_pwrite(pwrite),
      .o_paddr(paddr),
      .o_pwdata(pwdata),
      .o_pstrb(pstrb),
      .o_pprot(pprot),
      .i_prdata(prdata),
      .i_pready(pready),
      .i_pslverr(pslverr)
  );

  ozk_tb_cfr_driver driver[CHAINS];
  ozk_tb_dac_sink   sink  [CHAINS];

  for (genvar c = 0; c < CHAINS; c++) begin : g_chain
    ozk_tb_chain_if u_if (
        .i_clk  (clk),
        .i_cycle(cycle)
    );

    assign tx_valid[c] = u_if.tx_valid;
    assign tx_slot[c] = u_if.tx_slot;
    assign tx_pair[c] = u_if.tx_pair;
    assign u_if.dac_valid = dac_valid[c];
    assign u_if.dac_pair = dac_pair[c];

    initial begin
      driver[c] = new(c, u_if);
      sink[c]   = new(c, u_if);
      fork
        driver[c].run();
        sink[c].run();
      join_none
    end
  end

  ozk_tb_plant #(
      .CHAINS(CHAINS),
      .ORX_WIDTH(ORX_WIDTH)
  ) u_plant (
      .i_clk(clk),
      .i_dac_pair(dac_pair),
      .i_orx_sel(orx_sel),
      .o_orx_valid(orx_valid),
      .o_orx_pair(orx_pair),
      .o_orx_over(plant_over)
  );

  // test bookkeeping
  string test_name;
  string report_name;
  string case_dir;
  bit test_start;
  int tests_matched;
  int errors;
  longint unsigned max_cycles;
  int reset_first_cycle_errors;
  int reset_errors;
  int power_reset_clocks;
  bit power_reset_short;
  longint unsigned power_released;

  // identification outputs and the chain under test
  int info_fd;
  int trace_fd;
  int phase_fd;
  bit tracing;
  int chain;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("error: cycle %0d: %s", cycle, message);
  endfunction

  function automatic int sink_errors();
    int sum;
    sum = 0;
    foreach (sink[c]) sum += sink[c].errors;
    return sum;
  endfunction

  function automatic int total_errors();
    int sum;
    sum = errors + u_apb.errors + reset_errors + reset_first_cycle_errors;
    sum += sink_errors();
    return sum;
  endfunction

  // A scored test ends in DONE and leaves the verdict to its scoring script,
  // which never passes a run that printed FAIL.
  function automatic void finish(string figures, bit scored = 1'b0);
    int count;
    count = total_errors();
    if (info_fd != 0) begin
      $fwrite(info_fd, "tb_errors %0d\n", count);
      $fclose(info_fd);
      info_fd = 0;
    end
    if (trace_fd != 0) $fclose(trace_fd);
    if (phase_fd != 0) $fclose(phase_fd);
    trace_fd = 0;
    phase_fd = 0;
    if (count != 0) begin
      $display("FAIL %s: %0d errors; %s", report_name, count, figures);
      $fatal(1, "test failed");
    end else if (scored) begin
      $display("DONE %s: %s", report_name, figures);
      $finish;
    end else begin
      $display("PASS %s: %s", report_name, figures);
      $finish;
    end
  endfunction

  // cycle watchdog
  always_ff @(posedge clk) begin
    if (cycle >= max_cycles) begin
      $display("FAIL %s: watchdog at cycle %0d", report_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // Outputs are checked in every cycle in which i_rst_n is low, including
  // the first one, because the reset rule holds while the input is low. Only
  // the first cycle of the power-on reset is left out.
  bit powered;
  bit rst_n_last;
  initial begin
    powered = 1'b0;
    rst_n_last = 1'b1;
    reset_errors = 0;
    reset_first_cycle_errors = 0;
  end

  always @(posedge clk) begin
    if (!rst_n && (dac_valid != '0 || pready)) begin
      if (rst_n_last && powered) begin
        reset_first_cycle_errors++;
        $display("error: cycle %0d: first reset cycle, o_dac_valid %b o_pready %b", cycle,
                 dac_valid, pready);
      end else if (!rst_n_last) begin
        reset_errors++;
        if (reset_errors <= 5) begin
          $display("error: cycle %0d: in reset, o_dac_valid %b o_pready %b", cycle, dac_valid,
                   pready);
        end
      end
    end
    if (rst_n && !rst_n_last) powered = 1'b1;
    rst_n_last = rst_n;
  end

  // Per-clock trace of the chain under test. A row holds the pairs present
  // in its cycle and the PA output of the DAC pair of the cycle before.
  always @(negedge clk) begin
    if (tracing && trace_fd != 0) begin
      $fwrite(trace_fd, "%0d %0d %h %0d %h %.12e %.12e %.12e %.12e %0d %h %0d\n", cycle,
              tx_valid[chain], tx_pair[chain], dac_valid[chain], dac_pair[chain],
              u_plant.pa_re[chain][0], u_plant.pa_im[chain][0], u_plant.pa_re[chain][1],
              u_plant.pa_im[chain][1], orx_valid, orx_pair, orx_over);
    end
  end

  // Drives i_rst_n low for the given clocks and returns on the edge that
  // drives it high, so the caller's next drive lands in the first cycle out.
  task automatic reset_dut(int clocks);
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic void set_sink_checking(bit enable);
    foreach (sink[c]) sink[c].checking = enable;
  endfunction

  // Each test runs from its own initial block once test_start is set. The
  // count of blocks that took the name catches an unknown or doubled test.
  // A build with OZK_TB_ONLY set to a test name (+define+OZK_TB_ONLY="regs")
  // elaborates that one block, so the other test bodies are never compiled.
`ifdef OZK_TB_ONLY
  `define OZK_TB_TEST(NAME, CALL) \
  if (NAME == `OZK_TB_ONLY) begin \
    initial begin \
      wait (test_start); \
      if (test_name == NAME) begin \
        tests_matched++; \
        CALL; \
      end \
    end \
  end
`else
  `define OZK_TB_TEST(NAME, CALL) \
  initial begin \
    wait (test_start); \
    if (test_name == NAME) begin \
      tests_matched++; \
      CALL; \
    end \
  end
`endif

  `include "ozk_tb_checks.svh"
  `include "ozk_tb_registers.svh"
  `include "ozk_tb_identify_tasks.svh"
  `include "ozk_tb_tests.svh"

  `undef OZK_TB_TEST

  `include "ozk_tb_coverage.svh"

  initial begin
    errors = 0;
    info_fd = 0;
    trace_fd = 0;
    phase_fd = 0;
    tracing = 1'b0;
    chain = 0;
    test_start = 1'b0;
    tests_matched = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    if (!$value$plusargs("NAME=%s", report_name)) report_name = {"top_", test_name};
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("CASES=%s", case_dir)) case_dir = "dv/tests/cases";

    // A run with +POWER_RESET=<clocks> holds i_rst_n low for exactly that
    // many clocks from time zero and starts the test in the first clock out.
    // The default reset holds it for 9 clocks, the first of them before
    // reset_dut, and the test starts one clock later.
    power_reset_short = $value$plusargs("POWER_RESET=%d", power_reset_clocks);
    if (power_reset_short) begin
      reset_dut(power_reset_clocks);
    end else begin
      power_reset_clocks = 9;
      @(posedge clk);
      reset_dut(power_reset_clocks - 1);
    end
    power_released = cycle + 1;
    if (!power_reset_short) @(posedge clk);
    set_sink_checking(1'b1);

    test_start = 1'b1;
    @(posedge clk);
    if (tests_matched != 1) begin
      $display("FAIL %s: test %s matched %0d entries of the test list", report_name, test_name,
               tests_matched);
      $fatal(1, "unknown test");
    end
  end

endmodule
