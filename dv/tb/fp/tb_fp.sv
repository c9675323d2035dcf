`include "counts.vh"

module tb_fp;
  import ozk_pkg::*;
  import ozk_fp_pkg::*;

  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL fp_unit: watchdog after %0d clocks", cycle);
      $finish;
    end
  end

  // vectors
  logic [95:0] add_vec[`COUNT_ADD];
  logic [95:0] mul_vec[`COUNT_MUL];
  logic [95:0] cmp_vec[`COUNT_CMP];
  logic [127:0] from_vec[`COUNT_FROM];
  logic [95:0] to_vec[`COUNT_TO];
  logic [63:0] rsqrt_vec[`COUNT_RSQRT];
  logic [223:0] cmac_vec[`COUNT_CMAC];
  logic [95:0] cmac_result_vec[`COUNT_CMAC_RESULTS];
  logic [127:0] div_vec[`COUNT_DIV];

  initial begin
    $readmemh("add.hex", add_vec);
    $readmemh("mul.hex", mul_vec);
    $readmemh("cmp.hex", cmp_vec);
    $readmemh("from_fixed.hex", from_vec);
    $readmemh("to_fixed.hex", to_vec);
    $readmemh("rsqrt.hex", rsqrt_vec);
    $readmemh("cmac_terms.hex", cmac_vec);
    $readmemh("cmac_results.hex", cmac_result_vec);
    $readmemh("div.hex", div_vec);
  end

  // units under test
  logic  add_in;
  fp32_t add_a;
  fp32_t add_b;
  logic  add_out;
  fp32_t add_sum;

  ozk_fp_add u_add (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(add_in),
      .i_a    (add_a),
      .i_b    (add_b),
      .o_valid(add_out),
      .o_sum  (add_sum)
  );

  logic  mul_in;
  fp32_t mul_a;
  fp32_t mul_b;
  logic  mul_out;
  fp32_t mul_product;

  ozk_fp_mul u_mul (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (mul_in),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_valid  (mul_out),
      .o_product(mul_product)
  );

  logic  cmp_in;
  fp32_t cmp_a;
  fp32_t cmp_b;
  logic  cmp_out;
  logic  cmp_less;
  logic  cmp_equal;
  logic  cmp_greater;

  ozk_fp_cmp u_cmp (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (cmp_in),
      .i_a      (cmp_a),
      .i_b      (cmp_b),
      .o_valid  (cmp_out),
      .o_less   (cmp_less),
      .o_equal  (cmp_equal),
      .o_greater(cmp_greater)
  );

  logic from_in;
  logic signed [47:0] from_data;
  logic signed [7:0] from_scale;
  logic from_out;
  fp32_t from_result;

  ozk_fp_from_fixed #(
      .WIDTH(48),
      .FRAC (0)
  ) u_from (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(from_in),
      .i_data (from_data),
      .i_scale(from_scale),
      .o_valid(from_out),
      .o_data (from_result)
  );

  logic to_in;
  fp32_t to_data;
  logic to_out;
  logic signed [15:0] to_result;
  logic to_saturated;

  ozk_fp_to_fixed #(
      .WIDTH(16),
      .FRAC (13)
  ) u_to (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (to_in),
      .i_data     (to_data),
      .o_valid    (to_out),
      .o_data     (to_result),
      .o_saturated(to_saturated)
  );

  logic  rsqrt_in;
  fp32_t rsqrt_data;
  logic  rsqrt_ready;
  logic  rsqrt_out;
  fp32_t rsqrt_result;

  ozk_fp_rsqrt u_rsqrt (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(rsqrt_in),
      .i_data (rsqrt_data),
      .o_ready(rsqrt_ready),
      .o_valid(rsqrt_out),
      .o_data (rsqrt_result)
  );

  logic cmac_in;
  logic cmac_first;
  logic cmac_last;
  logic [4:0] cmac_index;
  cfp32_t cmac_a;
  cfp32_t cmac_b;
  cfp32_t cmac_c;
  logic cmac_conj_a;
  logic cmac_conj_b;
  logic cmac_negate;
  logic cmac_out;
  logic [4:0] cmac_out_index;
  logic [3:0] cmac_tag;
  cfp32_t cmac_result;
  logic cmac_active;

  ozk_fp_cmac u_cmac (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (cmac_in),
      .i_first (cmac_first),
      .i_last  (cmac_last),
      .i_index (cmac_index),
      .i_tag   (4'(cmac_index)),
      .i_a     (cmac_a),
      .i_b     (cmac_b),
      .i_c     (cmac_c),
      .i_conj_a(cmac_conj_a),
      .i_conj_b(cmac_conj_b),
      .i_negate(cmac_negate),
      .o_valid (cmac_out),
      .o_index (cmac_out_index),
      .o_tag   (cmac_tag),
      .o_result(cmac_result),
      .o_active(cmac_active)
  );

  logic div_start;
  logic [31:0] div_dividend;
  logic [15:0] div_divisor;
  logic div_busy;
  logic div_done;
  logic [31:0] div_quotient;
  logic [15:0] div_remainder;
  logic div_by_zero;

  ozk_seq_div #(
      .NUM_W(32),
      .DEN_W(16)
  ) u_div (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (div_start),
      .i_dividend   (div_dividend),
      .i_divisor    (div_divisor),
      .o_busy       (div_busy),
      .o_done       (div_done),
      .o_quotient   (div_quotient),
      .o_remainder  (div_remainder),
      .o_div_by_zero(div_by_zero)
  );

  // checkers: every result is compared in order, at the stated latency
  int add_sent = 0, add_seen = 0, add_bad = 0;
  int mul_sent = 0, mul_seen = 0, mul_bad = 0;
  int cmp_sent = 0, cmp_seen = 0, cmp_bad = 0;
  int from_seen = 0, from_bad = 0;
  int to_seen = 0, to_bad = 0;
  int cmac_seen = 0, cmac_bad = 0;
  int rsqrt_seen = 0, rsqrt_bad = 0, rsqrt_latency_bad = 0;
  int div_bad = 0;
  int sent_at[$];

  function automatic void report(string unit, int index, logic [127:0] got, logic [127:0] want);
    if (errors < 20) $display("  %s vector %0d: got %h expected %h", unit, index, got, want);
    errors++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && add_out) begin
      if (add_sum !== add_vec[add_seen][31:0]) begin
        add_bad++;
        report("add", add_seen, 128'(add_sum), 128'(add_vec[add_seen][31:0]));
      end
      add_seen++;
    end
    if (rst_n && mul_out) begin
      if (mul_product !== mul_vec[mul_seen][31:0]) begin
        mul_bad++;
        report("mul", mul_seen, 128'(mul_product), 128'(mul_vec[mul_seen][31:0]));
      end
      mul_seen++;
    end
    if (rst_n && cmp_out) begin
      if ({cmp_less, cmp_equal, cmp_greater} !== cmp_vec[cmp_seen][2:0]) begin
        cmp_bad++;
        report("cmp", cmp_seen, 128'({cmp_less, cmp_equal, cmp_greater}),
               128'(cmp_vec[cmp_seen][2:0]));
      end
      cmp_seen++;
    end
    if (rst_n && from_out) begin
      if (from_result !== from_vec[from_seen][31:0]) begin
        from_bad++;
        report("from_fixed", from_seen, 128'(from_result), 128'(from_vec[from_seen][31:0]));
      end
      from_seen++;
    end
    if (rst_n && to_out) begin
      if ({to_saturated, to_result} !== {to_vec[to_seen][0], to_vec[to_seen][47:32]}) begin
        to_bad++;
        report("to_fixed", to_seen, 128'({to_saturated, to_result}), 128'({
               to_vec[to_seen][0], to_vec[to_seen][47:32]}));
      end
      to_seen++;
    end
    if (rst_n && cmac_out) begin
      if ({cmac_out_index, cmac_result} !== {cmac_result_vec[cmac_seen][68:64],
                                             cmac_result_vec[cmac_seen][63:0]}
          || cmac_tag !== 4'(cmac_out_index)) begin
        cmac_bad++;
        report("cmac", cmac_seen, 128'({cmac_out_index, cmac_result}),
               128'(cmac_result_vec[cmac_seen][68:0]));
      end
      cmac_seen++;
    end
  end

  // latency of the pipelined units and the reciprocal square root
  int add_issue[$];
  int mul_issue[$];
  int rsqrt_issue[$];
  int rsqrt_expect[$];
  int latency_bad = 0;

  always @(posedge clk) begin
    if (rst_n && add_in) begin
      add_issue.push_back(cycle);
      add_sent++;
    end
    if (rst_n && mul_in) begin
      mul_issue.push_back(cycle);
      mul_sent++;
    end
    if (rst_n && cmp_in) cmp_sent++;
    if (rst_n && add_out) begin
      if (cycle - add_issue.pop_front() != FP_ADD_LATENCY) latency_bad++;
    end
    if (rst_n && mul_out) begin
      if (cycle - mul_issue.pop_front() != FP_MUL_LATENCY) latency_bad++;
    end
    if (rst_n && rsqrt_in && rsqrt_ready) rsqrt_issue.push_back(cycle);
    if (rst_n && rsqrt_out) begin
      if (cycle - rsqrt_issue.pop_front() != FP_RSQRT_LATENCY) rsqrt_latency_bad++;
      if (rsqrt_result !== rsqrt_vec[rsqrt_seen][31:0]) begin
        rsqrt_bad++;
        report("rsqrt", rsqrt_seen, 128'(rsqrt_result), 128'(rsqrt_vec[rsqrt_seen][31:0]));
      end
      rsqrt_seen++;
    end
  end

  // stimulus changes on the falling edge
  task automatic stream_add_mul_cmp();
    int add_next;
    add_next = 0;
    for (int index = 0; index < `COUNT_MUL || add_next < `COUNT_ADD; index++) begin
      @(negedge clk);
      add_in = add_next < `COUNT_ADD && ($urandom % 8 != 0);
      if (add_in) begin
        add_a = add_vec[add_next][95:64];
        add_b = add_vec[add_next][63:32];
        add_next++;
      end
      mul_in = index < `COUNT_MUL;
      mul_a  = mul_vec[index%`COUNT_MUL][95:64];
      mul_b  = mul_vec[index%`COUNT_MUL][63:32];
      cmp_in = index < `COUNT_CMP;
      cmp_a  = cmp_vec[index%`COUNT_CMP][95:64];
      cmp_b  = cmp_vec[index%`COUNT_CMP][63:32];
    end
    @(negedge clk);
    add_in = 1'b0;
    mul_in = 1'b0;
    cmp_in = 1'b0;
  endtask

  task automatic stream_conversions();
    for (int index = 0; index < `COUNT_FROM; index++) begin
      @(negedge clk);
      from_in = 1'b1;
      from_data = from_vec[index][111:64];
      from_scale = from_vec[index][39:32];
      to_in = 1'b1;
      to_data = to_vec[index][95:64];
    end
    @(negedge clk);
    from_in = 1'b0;
    to_in   = 1'b0;
  endtask

  task automatic stream_cmac();
    for (int index = 0; index < `COUNT_CMAC; index++) begin
      @(negedge clk);
      cmac_in = 1'b1;
      {cmac_first, cmac_last, cmac_index[2:0], cmac_conj_a, cmac_conj_b, cmac_negate} =
          cmac_vec[index][199:192];
      cmac_index[4:3] = '0;
      cmac_a = cmac_vec[index][191:128];
      cmac_b = cmac_vec[index][127:64];
      cmac_c = cmac_vec[index][63:0];
    end
    @(negedge clk);
    cmac_in = 1'b0;
  endtask

  task automatic run_rsqrt();
    for (int index = 0; index < `COUNT_RSQRT; index++) begin
      @(negedge clk);
      while (!rsqrt_ready) @(negedge clk);
      rsqrt_in   = 1'b1;
      rsqrt_data = rsqrt_vec[index][63:32];
      @(negedge clk);
      rsqrt_in = 1'b0;
      while (rsqrt_seen <= index) @(negedge clk);
    end
  endtask

  task automatic run_div();
    int start;
    for (int index = 0; index < `COUNT_DIV; index++) begin
      @(negedge clk);
      div_start = 1'b1;
      div_dividend = div_vec[index][127:96];
      div_divisor = div_vec[index][79:64];
      start = cycle;
      @(negedge clk);
      div_start = 1'b0;
      while (!div_done) @(negedge clk);
      if (cycle - start != 33) div_bad++;
      if (div_vec[index][79:64] == 0) begin
        if (!div_by_zero || div_quotient !== '1) div_bad++;
      end else if (div_by_zero || div_quotient !== div_vec[index][63:32] ||
                   div_remainder !== div_vec[index][15:0]) begin
        div_bad++;
        report("div", index, 128'({div_quotient, div_remainder}), 128'({
               div_vec[index][63:32], div_vec[index][15:0]}));
      end
    end
  endtask

  initial begin
    add_in = 0;
    mul_in = 0;
    cmp_in = 0;
    from_in = 0;
    to_in = 0;
    rsqrt_in = 0;
    cmac_in = 0;
    div_start = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fork
      stream_add_mul_cmp();
      stream_conversions();
      stream_cmac();
      run_rsqrt();
      run_div();
    join
    repeat (80) @(negedge clk);

    if (add_seen != `COUNT_ADD || mul_seen != `COUNT_MUL || cmp_seen != `COUNT_CMP ||
        from_seen != `COUNT_FROM || to_seen != `COUNT_TO || cmac_seen != `COUNT_CMAC_RESULTS ||
        rsqrt_seen != `COUNT_RSQRT) begin
      $display("  result counts: add %0d mul %0d cmp %0d from %0d to %0d cmac %0d rsqrt %0d",
               add_seen, mul_seen, cmp_seen, from_seen, to_seen, cmac_seen, rsqrt_seen);
      errors++;
    end
    if (latency_bad != 0 || rsqrt_latency_bad != 0) begin
      $display("  latency mismatches: %0d pipelined, %0d rsqrt", latency_bad, rsqrt_latency_bad);
      errors++;
    end
    if (cmac_active) errors++;
    errors += div_bad;

    if (errors == 0) begin
      $display(
          "PASS fp_unit: add %0d, mul %0d, cmp %0d, from_fixed %0d, to_fixed %0d, rsqrt %0d, cmac %0d results, div %0d, all bit-exact with numpy.float32",
          add_seen, mul_seen, cmp_seen, from_seen, to_seen, rsqrt_seen, cmac_seen, `COUNT_DIV);
    end else begin
      $display(
          "FAIL fp_unit: %0d errors (add %0d mul %0d cmp %0d from %0d to %0d rsqrt %0d cmac %0d div %0d)",
          errors, add_bad, mul_bad, cmp_bad, from_bad, to_bad, rsqrt_bad, cmac_bad, div_bad);
      $fatal(1);
    end
    $finish;
  end

endmodule
