`include "cases.vh"

module tb_solver;
  import ozk_pkg::*;
  import ozk_fp_pkg::*;

  localparam int CASE_WORDS = 4 + COEFFS + GRAM_DEPTH + 2 * COEFFS;
  localparam int SHIFT_BASE = 4;
  localparam int GRAM_BASE = SHIFT_BASE + COEFFS;
  localparam int LIVE_BASE = GRAM_BASE + GRAM_DEPTH;
  localparam int EXPECT_BASE = LIVE_BASE + COEFFS;
  localparam int CASE_WATCHDOG = 100000;
  localparam int BUDGET = 35000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // solver
  logic start;
  solve_mode_e mode;
  solver_cfg_t cfg;
  col_shift_t [COEFFS-1:0] col_shift;
  logic busy;
  logic done;
  logic fail;
  err_e err;
  fp32_t cond_estimate;
  fp32_t theta_norm;
  logic gram_we;
  logic gram_rd;
  logic [GRAM_ADDR_W-1:0] gram_addr;
  cfp32_t gram_wdata;
  logic gram_rd_valid;
  cfp32_t gram_rd_data;
  logic theta_rd_req;
  logic [COEFF_W-1:0] theta_rd_index;
  logic theta_rd_gnt;
  logic theta_rd_valid;
  cfp32_t theta_rd_data;
  logic theta_wr_valid;
  logic [COEFF_W-1:0] theta_wr_index;
  cfp32_t theta_wr_data;
  logic theta_wr_gnt;

  ozk_solver u_solver (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_mode          (mode),
      .i_cfg           (cfg),
      .i_col_shift     (col_shift),
      .o_busy          (busy),
      .o_done          (done),
      .o_fail          (fail),
      .o_err           (err),
      .o_cond_estimate (cond_estimate),
      .o_theta_norm    (theta_norm),
      .i_gram_we       (gram_we),
      .i_gram_rd       (gram_rd),
      .i_gram_addr     (gram_addr),
      .i_gram_wdata    (gram_wdata),
      .o_gram_rd_valid (gram_rd_valid),
      .o_gram_rd_data  (gram_rd_data),
      .o_theta_rd_req  (theta_rd_req),
      .o_theta_rd_index(theta_rd_index),
      .i_theta_rd_gnt  (theta_rd_gnt),
      .i_theta_rd_valid(theta_rd_valid),
      .i_theta_rd_data (theta_rd_data),
      .o_theta_wr_valid(theta_wr_valid),
      .o_theta_wr_index(theta_wr_index),
      .o_theta_wr_data (theta_wr_data),
      .i_theta_wr_gnt  (theta_wr_gnt)
  );

  // LUT generator on the written theta
  logic lut_start;
  logic lut_busy;
  logic lut_done;
  logic [15:0] lut_sat_count;
  logic lut_rd_req;
  logic [COEFF_W-1:0] lut_rd_index;
  logic lut_rd_gnt;
  logic lut_rd_valid;
  cfp32_t lut_rd_data;
  lut_write_t lut_wr;
  coeff_map_t [COEFFS-1:0] coeff_map;

  ozk_lut_gen #(
      .BRANCHES(MACRO_BRANCHES)
  ) u_lut_gen (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (lut_start),
      .i_bank          (1'b1),
      .i_coeff_map     (coeff_map),
      .o_busy          (lut_busy),
      .o_done          (lut_done),
      .o_sat_count     (lut_sat_count),
      .o_theta_rd_req  (lut_rd_req),
      .o_theta_rd_index(lut_rd_index),
      .i_theta_rd_gnt  (lut_rd_gnt),
      .i_theta_rd_valid(lut_rd_valid),
      .i_theta_rd_data (lut_rd_data),
      .o_lut_wr        (lut_wr)
  );

  // bank manager model: grants at random, read data one to three clocks later
  logic [63:0] case_words[CASE_WORDS];
  cfp32_t written[COEFFS];
  int written_count;
  int write_order_bad;
  int read_delay;
  logic [COEFF_W-1:0] read_index;
  logic read_pending;
  int lut_delay;
  logic [COEFF_W-1:0] lut_index;
  logic lut_pending;
  int lut_writes;
  logic clear_counts;

  always @(posedge clk) begin
    theta_rd_valid <= 1'b0;
    lut_rd_valid   <= 1'b0;
    if (!rst_n) begin
      read_pending <= 1'b0;
      lut_pending  <= 1'b0;
    end else if (read_pending) begin
      if (read_delay == 0) begin
        theta_rd_valid <= 1'b1;
        theta_rd_data  <= case_words[LIVE_BASE+int'(read_index)];
        read_pending   <= 1'b0;
      end else begin
        read_delay <= read_delay - 1;
      end
    end else if (theta_rd_req && theta_rd_gnt) begin
      read_pending <= 1'b1;
      read_index   <= theta_rd_index;
      read_delay   <= $urandom % 3;
    end
    if (lut_pending) begin
      if (lut_delay == 0) begin
        lut_rd_valid <= 1'b1;
        lut_rd_data  <= written[lut_index];
        lut_pending  <= 1'b0;
      end else begin
        lut_delay <= lut_delay - 1;
      end
    end else if (lut_rd_req && lut_rd_gnt) begin
      lut_pending <= 1'b1;
      lut_index   <= lut_rd_index;
      lut_delay   <= $urandom % 3;
    end
    if (clear_counts) begin
      written_count <= 0;
      write_order_bad <= 0;
      lut_writes <= 0;
    end else begin
      if (theta_wr_valid && theta_wr_gnt) begin
        if (theta_wr_index != COEFF_W'(written_count)) write_order_bad <= write_order_bad + 1;
        written[theta_wr_index] <= theta_wr_data;
        written_count <= written_count + 1;
      end
      if (lut_wr.valid) lut_writes <= lut_writes + 1;
    end
  end

  always @(negedge clk) begin
    theta_rd_gnt = ($urandom % 2) == 0;
    theta_wr_gnt = ($urandom % 2) == 0;
    lut_rd_gnt   = ($urandom % 4) != 0;
  end

  // coefficient map of the test basis
  initial begin
    for (int j = 0; j < COEFFS; j++) begin
      coeff_map[j].enable = 1'b1;
      if (j < 5) begin
        coeff_map[j].branch = '0;
        coeff_map[j].power  = POWER_W'(j);
      end else if (j < 27) begin
        coeff_map[j].branch = BRANCH_W'(1 + (j - 5) / 2);
        coeff_map[j].power  = POWER_W'((j - 5) % 2);
      end else begin
        coeff_map[j].branch = BRANCH_W'(j - 26);
        coeff_map[j].power  = POWER_W'(2);
      end
    end
  end

  int results;
  int current_case = 0;
  int last_state = 0;
  int worst_total;

  // phase boundaries for the clock breakdown
  always @(posedge clk) begin
    if (int'(u_solver.u_seq.state_r) != last_state) begin
      $fdisplay(results, "state %0d %0d %0d", current_case, int'(u_solver.u_seq.state_r), cycle);
      last_state <= int'(u_solver.u_seq.state_r);
    end
  end
  int passed_cases;

  // the first write is driven at once when the caller is already on a falling edge
  task automatic load_store(bit immediate = 1'b0);
    for (int address = 0; address < GRAM_DEPTH; address++) begin
      if (!(immediate && address == 0)) @(negedge clk);
      gram_we = 1'b1;
      gram_addr = GRAM_ADDR_W'(address);
      gram_wdata = case_words[GRAM_BASE+address];
    end
    @(negedge clk);
    gram_we = 1'b0;
    // debug read-back of a few words
    for (int probe = 0; probe < 6; probe++) begin
      int address;
      address   = (probe * 97 + 5) % GRAM_DEPTH;
      gram_rd   = 1'b1;
      gram_addr = GRAM_ADDR_W'(address);
      @(negedge clk);
      gram_rd = 1'b0;
      if (!gram_rd_valid || gram_rd_data !== case_words[GRAM_BASE+address]) begin
        $display("  store read-back of %0d failed", address);
        errors++;
      end
    end
  endtask

  task automatic run_case(int number, bit immediate = 1'b0);
    string name;
    int start_cycle;
    int solver_clocks;
    int lut_clocks;
    int case_errors;
    logic failed;
    err_e got_err;
    err_e expected_err;
    current_case = number;
    name = $sformatf("case_%02d.hex", number);
    $readmemh(name, case_words);
    case_errors = 0;
    load_store(immediate);

    mode = solve_mode_e'(case_words[0][32]);
    expected_err = err_e'(case_words[0][4:0]);
    cfg.loading = case_words[1][63:32];
    cfg.cond_limit = case_words[1][31:0];
    cfg.norm_limit = case_words[2][63:32];
    cfg.mu = case_words[2][31:0];
    for (int j = 0; j < COEFFS; j++) col_shift[j] = col_shift_t'(case_words[SHIFT_BASE+j]);
    clear_counts = 1'b1;
    @(negedge clk);
    clear_counts = 1'b0;
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    while (!done && !fail) begin
      @(negedge clk);
      if (cycle - start_cycle > CASE_WATCHDOG) begin
        $display("FAIL solver_unit: case %0d watchdog", number);
        $fatal(1);
      end
    end
    solver_clocks = cycle - start_cycle;
    failed = fail;
    got_err = err;

    // outcome against the NumPy model
    if (failed) begin
      if (expected_err == ERR_NONE || got_err != expected_err) case_errors++;
      if (written_count != 0) case_errors++;
    end else begin
      if (expected_err != ERR_NONE) case_errors++;
      if (written_count != COEFFS || write_order_bad != 0) case_errors++;
      for (int j = 0; j < COEFFS; j++) begin
        if (written[j] !== case_words[EXPECT_BASE+j]) begin
          if (case_errors < 4) begin
            $display("  case %0d theta %0d: got %h expected %h", number, j, written[j],
                     case_words[EXPECT_BASE+j]);
          end
          case_errors++;
        end
      end
    end
    if (expected_err != ERR_PIVOT && cond_estimate !== case_words[3][63:32]) begin
      $display("  case %0d cond %h expected %h", number, cond_estimate, case_words[3][63:32]);
      case_errors++;
    end
    if (expected_err inside {ERR_NONE, ERR_NORM} && theta_norm !== case_words[3][31:0]) begin
      $display("  case %0d norm %h expected %h", number, theta_norm, case_words[3][31:0]);
      case_errors++;
    end
    @(negedge clk);
    if (busy) case_errors++;

    // LUT generation after a good solve
    lut_clocks = 0;
    if (!failed) begin
      lut_start   = 1'b1;
      start_cycle = cycle;
      @(negedge clk);
      lut_start = 1'b0;
      while (!lut_done) begin
        @(negedge clk);
        if (cycle - start_cycle > CASE_WATCHDOG) begin
          $display("FAIL solver_unit: case %0d LUT generator watchdog", number);
          $fatal(1);
        end
      end
      lut_clocks = cycle - start_cycle;
      if (lut_writes != MACRO_BRANCHES * LUT_NODES) case_errors++;
      if (solver_clocks + lut_clocks > worst_total) worst_total = solver_clocks + lut_clocks;
    end

    $fdisplay(results,
              "case %0d err %0d cond %h norm %h solver_clocks %0d lut_clocks %0d errors %0d",
              number, failed ? got_err : ERR_NONE, cond_estimate, theta_norm, solver_clocks,
              lut_clocks, case_errors);
    for (int j = 0; j < COEFFS; j++) begin
      $fdisplay(results, "theta %0d %0d %h", number, j, failed ? 64'd0 : written[j]);
    end
    if (case_errors == 0) passed_cases++;
    errors += case_errors;
    $display("  case %0d: err %0d, %0d solver clocks, %0d LUT clocks, %0d mismatches", number,
             failed ? got_err : ERR_NONE, solver_clocks, lut_clocks, case_errors);
  endtask

  initial begin
    start = 1'b0;
    lut_start = 1'b0;
    gram_we = 1'b0;
    gram_rd = 1'b0;
    gram_addr = '0;
    gram_wdata = '0;
    clear_counts = 1'b1;
    worst_total = 0;
    passed_cases = 0;
    results = $fopen("solver_results.txt", "w");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    clear_counts = 1'b0;

    for (int number = 0; number < `CASES; number++) run_case(number);

    run_reset_case();
    $fclose(results);

    if (worst_total > BUDGET) begin
      $display("  solver plus LUT generator took %0d clocks, limit %0d", worst_total, BUDGET);
      errors++;
    end
    if (errors == 0) begin
      $display(
          "TB PASS solver_unit: %0d cases bit-exact with the NumPy FP32 model, worst solver plus LUT generator %0d clocks (limit %0d)",
          passed_cases, worst_total, BUDGET);
    end else begin
      $display("TB FAIL solver_unit: %0d mismatches, %0d of %0d cases clean", errors, passed_cases,
               `CASES);
    end
    $finish;
  end

  // reset in the middle of a factorization, then a store write on the first
  // clock out of reset and a full solve that must still match the model
  task automatic run_reset_case();
    int errors_before;
    $readmemh("case_00.hex", case_words);
    load_store();
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (3000) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (busy || done || fail || theta_rd_req || theta_wr_valid || gram_rd_valid) begin
      $display("  solver outputs active in reset");
      errors++;
    end
    errors_before = errors;
    rst_n = 1'b1;
    run_case(0, 1'b1);
    if (errors != errors_before) $display("  solve after the mid-run reset failed");
  endtask

endmodule
