module ozk_tb_top
  import ozk_pkg::*;
  import ozk_plant_pkg::*;
  import ozk_tb_limiter_pkg::*;
  import ozk_tb_pkg::*;
;

`ifdef OZK_TB_SMALL
  `define OZK_TB_DUT ozk_dpd_small
  localparam int CHAINS = SMALL_CHAINS;
  localparam int ORX_WIDTH = SMALL_ORX_WIDTH;
  localparam build_e BUILD = BUILD_SMALL;
`else
  `define OZK_TB_DUT ozk_dpd_macro
  localparam int CHAINS = MACRO_CHAINS;
  localparam int ORX_WIDTH = MACRO_ORX_WIDTH;
  localparam build_e BUILD = BUILD_MACRO;
`endif

  // 307.2 MHz
  localparam real CLOCK_PERIOD_NS = 1000.0 / 307.2;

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
      .o_orx_over(orx_over)
  );

  // test bookkeeping
  string test_name;
  string report_name;
  int errors;
  longint unsigned max_cycles;
  int reset_first_cycle_errors;
  int reset_errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("error: cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [15:0] chain_reg(int chain, logic [7:0] offset);
    return REG_CHAIN_BASE + 16'(chain) * REG_CHAIN_STRIDE + 16'(offset);
  endfunction

  function automatic int total_errors();
    int sum;
    sum = errors + u_apb.errors + reset_errors + reset_first_cycle_errors;
    sum += sink_errors();
    return sum;
  endfunction

  function automatic int sink_errors();
    int sum;
    sum = 0;
    foreach (sink[c]) sum += sink[c].errors;
    return sum;
  endfunction

  function automatic void finish(string figures);
    int count;
    count = total_errors();
    if (count == 0) begin
      $display("PASS %s: %s", report_name, figures);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors; %s", report_name, count, figures);
      $fatal(1, "test failed");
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

  `include "ozk_tb_checks.svh"
  `include "ozk_tb_registers.svh"
  `include "ozk_tb_test_bypass.svh"
  `include "ozk_tb_test_peak_limit.svh"
  `include "ozk_tb_test_reset.svh"
  `include "ozk_tb_test_regs.svh"
  `include "ozk_tb_test_plant.svh"

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    if (!$value$plusargs("NAME=%s", report_name)) report_name = {"top_", test_name};
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;

    @(posedge clk);
    reset_dut(8);
    @(posedge clk);
    set_sink_checking(1'b1);

    case (test_name)
      "bypass": test_bypass();
      "peak_limit": test_peak_limit();
      "reset": test_reset();
      "regs": test_regs();
      "plant": test_plant();
      default: begin
        $display("FAIL %s: unknown test", report_name);
        $fatal(1, "unknown test");
      end
    endcase
  end

endmodule
