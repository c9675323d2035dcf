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

  assign guard_limit = limit_r[LIMITER_LATENCY-GUARD_CLOCKS];

  // guard input and limit, squared where the guard squares them and carried to the output
  localparam int GUARD_STAGES = LIMITER_LATENCY - GUARD_CLOCKS;

  pair_t guard_pair_r[GUARD_STAGES];
  logic [SQUARE_W-1:0] guard_square_i_r[GUARD_STAGES][LANES];
  logic [SQUARE_W-1:0] guard_square_q_r[GUARD_STAGES][LANES];
  logic [SQUARE_W-1:0] guard_limit_sq_r[GUARD_STAGES];

  always_ff @(posedge i_clk) begin
    guard_pair_r[0] <= u_dut.z5_r;
    guard_limit_sq_r[0] <= SQUARE_W'(i_limit) * SQUARE_W'(i_limit);
    for (int lane = 0; lane < LANES; lane++) begin
      guard_square_i_r[0][lane] <=
          unsigned'(SQUARE_W'(u_dut.z5_r[lane].i) * SQUARE_W'(u_dut.z5_r[lane].i));
      guard_square_q_r[0][lane] <=
          unsigned'(SQUARE_W'(u_dut.z5_r[lane].q) * SQUARE_W'(u_dut.z5_r[lane].q));
    end
    for (int stage = 1; stage < GUARD_STAGES; stage++) begin
      guard_pair_r[stage] <= guard_pair_r[stage-1];
      guard_limit_sq_r[stage] <= guard_limit_sq_r[stage-1];
      guard_square_i_r[stage] <= guard_square_i_r[stage-1];
      guard_square_q_r[stage] <= guard_square_q_r[stage-1];
    end
  end

  logic [LANE_POWER_W-1:0] guard_limit_sq;
  pair_t guard_pair;

  assign guard_limit_sq = LANE_POWER_W'(guard_limit_sq_r[GUARD_STAGES-1]);
  assign guard_pair = guard_pair_r[GUARD_STAGES-1];

  // guard decision and clamp bound of the pair now at the output
  logic hit_out_r[LANES];
  mag_t clamp_out_r;

  always_ff @(posedge i_clk) begin
    clamp_out_r <= u_dut.clamp7_r;
    for (int lane = 0; lane < LANES; lane++) hit_out_r[lane] <= u_dut.hit7_r[lane];
  end

  // output squares, each with its bound lemma
  logic [LANE_POWER_W-1:0] square_i  [LANES];
  logic [LANE_POWER_W-1:0] square_q  [LANES];
  logic [LANE_POWER_W-1:0] clamp_sq_i[LANES];
  logic [LANE_POWER_W-1:0] clamp_sq_q[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_square
    ozk_square_bound_formal u_bound_i (
        .i_clk          (i_clk),
        .i_sample       (pair[lane].i),
        .i_bound        (clamp_out_r),
        .o_sample_square(square_i[lane]),
        .o_bound_square (clamp_sq_i[lane])
    );

    ozk_square_bound_formal u_bound_q (
        .i_clk          (i_clk),
        .i_sample       (pair[lane].q),
        .i_bound        (clamp_out_r),
        .o_sample_square(square_q[lane]),
        .o_bound_square (clamp_sq_q[lane])
    );
  end

  function automatic logic within_clamp(sample_t sample, mag_t bound);
    logic signed [SAMPLE_W+1:0] sample_wide;
    logic signed [SAMPLE_W+1:0] bound_wide;
    sample_wide = (SAMPLE_W + 2)'(sample);
    bound_wide  = (SAMPLE_W + 2)'(signed'({1'b0, bound}));
    return sample_wide <= bound_wide && sample_wide >= -bound_wide;
  endfunction

  // a passed pair is checked through the squares taken at the guard input, because squaring
  // the output again would make the solver match two multipliers of different clocks
  logic [LANE_POWER_W-1:0] pass_power[LANES];
  logic [LANE_POWER_W-1:0] clamp_power[LANES];
  logic pass_within_limit[LANES];
  logic clamp_within_limit[LANES];
  logic within_limit[LANES];
  logic in_clamp_box[LANES];
  logic guard_decision[LANES];
  logic clamp_factor;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pass_power[lane] = LANE_POWER_W'(guard_square_i_r[GUARD_STAGES-1][lane]) +
          LANE_POWER_W'(guard_square_q_r[GUARD_STAGES-1][lane]);
      clamp_power[lane] = square_i[lane] + square_q[lane];
      pass_within_limit[lane] = hit_out_r[lane] ||
          pair[lane] == guard_pair[lane] && pass_power[lane] <= guard_limit_sq;
      clamp_within_limit[lane] = !hit_out_r[lane] || clamp_power[lane] <= guard_limit_sq;
      within_limit[lane] = pass_within_limit[lane] && clamp_within_limit[lane];
      in_clamp_box[lane] = !hit_out_r[lane] ||
          within_clamp(pair[lane].i, clamp_out_r) && within_clamp(pair[lane].q, clamp_out_r);
      guard_decision[lane] = hit_out_r[lane] == (pass_power[lane] > guard_limit_sq);
    end
  end

  assign clamp_factor = (clamp_sq_i[0] << 1) <= guard_limit_sq;

  // verilog_format: off
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // the clamp factor has its own task and is assumed in the main proof
`ifdef PROVE_CLAMP_FACTOR
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_clamp_factor : assert (!valid || clamp_factor);
    end
  end
`else
  always_comb begin
    if (!init_r && i_rst_n && valid) assume (clamp_factor);
  end

`ifdef PROVE_CLAMPED
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_clamp_within_limit_0 : assert (!valid || clamp_within_limit[0]);
      a_clamp_within_limit_1 : assert (!valid || clamp_within_limit[1]);
      a_clamp_box_0 : assert (!valid || in_clamp_box[0]);
      a_clamp_box_1 : assert (!valid || in_clamp_box[1]);
    end
  end
`else
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_pass_within_limit_0 : assert (!valid || pass_within_limit[0]);
      a_pass_within_limit_1 : assert (!valid || pass_within_limit[1]);
      a_guard_decision_0 : assert (!valid || guard_decision[0]);
      a_guard_decision_1 : assert (!valid || guard_decision[1]);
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
`endif
`endif

`else
  a_within_limit_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> within_limit[0]);

  a_within_limit_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> within_limit[1]);

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == valid_r[LIMITER_LATENCY]);

  a_zero_when_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid |-> pair == '0 && !guard_hit);

  a_clamp_box_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> in_clamp_box[0]);

  a_clamp_box_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> in_clamp_box[1]);

  a_guard_decision_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> guard_decision[0]);

  a_guard_decision_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> guard_decision[1]);

  a_clamp_factor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> clamp_factor);

  a_guard_idle_when_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid && limit_r[LIMITER_LATENCY] == guard_limit |-> !guard_hit);
`endif
  // verilog_format: on

endmodule
