module ozk_peak_limiter_formal
  import ozk_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_valid,
    input pair_t i_pair,
    input mag_t  i_limit
);

  localparam int LANES = 2;
  localparam int GUARD_CLOCKS = 5;
  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int LANE_POWER_W = SQUARE_W + 1;

  logic  valid;
  pair_t pair;
  logic  guard_hit;

  ozk_peak_limiter u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_pair     (i_pair),
      .i_limit    (i_limit),
      .o_valid    (valid),
      .o_pair     (pair),
      .o_guard_hit(guard_hit)
  );

  // limit and valid history, index is clocks ago
  mag_t limit_r[1:LIMITER_LATENCY];
  logic valid_r[1:LIMITER_LATENCY];

  always_ff @(posedge i_clk) begin
    limit_r[1] <= i_limit;
    for (int age = 2; age <= LIMITER_LATENCY; age++) limit_r[age] <= limit_r[age-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int age = 1; age <= LIMITER_LATENCY; age++) valid_r[age] <= 1'b0;
    end else begin
      valid_r[1] <= i_valid;
      for (int age = 2; age <= LIMITER_LATENCY; age++) valid_r[age] <= valid_r[age-1];
    end
  end

  // the guard takes the limit GUARD_CLOCKS after the pair enters
  mag_t guard_limit;
  logic [LANE_POWER_W-1:0] guard_limit_sq;
  logic [LANE_POWER_W-1:0] power[LANES];
  logic within_limit[LANES];

  assign guard_limit = limit_r[LIMITER_LATENCY-GUARD_CLOCKS];
  assign guard_limit_sq = LANE_POWER_W'(guard_limit) * LANE_POWER_W'(guard_limit);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      power[lane] = LANE_POWER_W'(SQUARE_W'(pair[lane].i) * SQUARE_W'(pair[lane].i))
                  + LANE_POWER_W'(SQUARE_W'(pair[lane].q) * SQUARE_W'(pair[lane].q));
      within_limit[lane] = power[lane] <= guard_limit_sq;
    end
  end

  logic run_r;

  always_ff @(posedge i_clk) run_r <= i_rst_n;

  // verilog_format: off
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_within_limit_0 : assert (!valid || within_limit[0]);
      a_within_limit_1 : assert (!valid || within_limit[1]);
      a_valid_latency : assert (valid == valid_r[LIMITER_LATENCY]);
      a_zero_when_invalid : assert (valid || pair == '0 && !guard_hit);
    end
  end

  // induction lemma on the valid pipeline
  always_comb begin
    if (!init_r && i_rst_n) begin
      for (int age = 1; age <= LIMITER_LATENCY; age++) begin
        assert (u_dut.valid_r[age] == valid_r[age]);
      end
    end
  end

`else
  a_within_limit_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> within_limit[0]);

  a_within_limit_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> within_limit[1]);

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == valid_r[LIMITER_LATENCY]);

  a_zero_when_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid |-> pair == '0 && !guard_hit);

  a_guard_idle_when_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid && limit_r[LIMITER_LATENCY] == guard_limit |-> !guard_hit);
`endif
  // verilog_format: on

endmodule
