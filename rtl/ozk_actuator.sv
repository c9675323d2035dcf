module ozk_actuator
  import ozk_pkg::*;
#(
    parameter int BRANCHES = MACRO_BRANCHES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_tx_valid,
    input logic i_tx_slot,
    input pair_t i_tx_pair,
    input play_stream_t i_play,
    input logic i_src_play,

    input logic i_arm,
    input sel_e i_arm_sel,
    input logic i_arm_now,
    input logic i_withdraw,
    input logic [31:0] i_strobe_timeout,
    output logic o_ack,
    output logic o_timeout_hit,
    output logic o_armed,
    output logic o_drain,
    output sel_e o_live_sel,

    input branch_cfg_t [BRANCHES-1:0] i_branch_cfg,
    input mag_t i_peak_limit,
    output logic o_guard_hit,

    input lut_write_t i_lut_wr,
    input logic i_lut_rd_en,
    input logic i_lut_rd_bank,
    input logic [BRANCH_W-1:0] i_lut_rd_branch,
    input logic [NODE_W-1:0] i_lut_rd_node,
    output lut_entry_t o_lut_rd_data,

    output tap_stream_t o_tap,

    output logic  o_dac_valid,
    output pair_t o_dac_pair
);

  localparam int LANES = 2;
  localparam int BRANCH_LATENCY = 6;
  localparam int TREE_LEVELS = 4;
  localparam int TREE_TERMS = BRANCHES + 1;
  localparam int SUM_W = PRODUCT_W + TREE_LEVELS;
  localparam int WINDOW_STAGE = 1 + CORDIC_LATENCY;
  localparam int DEEPEST_PAIR = (TAP_SAMPLES - 2) / 2;
  localparam int HISTORY_STAGE = WINDOW_STAGE + DEEPEST_PAIR;
  localparam int ROUND_STAGE = WINDOW_STAGE + BRANCH_LATENCY + TREE_LEVELS + 1;
  localparam logic signed [PRODUCT_W-1:0] ROUND_TERM = PRODUCT_W'(1 << (LUT_FRAC_BITS - 1));
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (SAMPLE_W - 1));

  if (ROUND_STAGE + LIMITER_LATENCY != ACT_LATENCY) begin : g_latency_check
    $error("actuator stages do not add up to ACT_LATENCY");
  end
  if (BRANCHES < 1 || BRANCHES > MAX_BRANCHES) begin : g_branch_check
    $error("BRANCHES out of range");
  end

  // source select
  logic  in_valid;
  logic  in_strobe;
  pair_t in_pair;

  always_comb begin
    if (i_src_play) begin
      in_valid  = i_play.valid;
      in_strobe = i_play.valid && i_play.first;
      in_pair   = i_play.pair;
    end else begin
      in_valid  = i_tx_valid;
      in_strobe = i_tx_valid && i_tx_slot;
      in_pair   = i_tx_pair;
    end
  end

  // selection tag of the pair entering the input stage
  sel_e sel;

  ozk_select_ctrl u_select_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_strobe        (in_strobe),
      .i_arm           (i_arm),
      .i_arm_sel       (i_arm_sel),
      .i_arm_now       (i_arm_now),
      .i_withdraw      (i_withdraw),
      .i_strobe_timeout(i_strobe_timeout),
      .o_sel           (sel),
      .o_ack           (o_ack),
      .o_timeout_hit   (o_timeout_hit),
      .o_armed         (o_armed),
      .o_drain         (o_drain)
  );

  assign o_live_sel = sel;

  // pair pipeline, index is the stage number
  logic  valid_r  [  1:ROUND_STAGE];
  sel_e  tag_r    [2:ROUND_STAGE-1];
  pair_t x_r      [ 1:WINDOW_STAGE];
  logic  strobe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= ROUND_STAGE; stage++) valid_r[stage] <= 1'b0;
      for (int stage = 2; stage < ROUND_STAGE; stage++) tag_r[stage] <= SEL_BYPASS;
      strobe_r <= 1'b0;
    end else begin
      valid_r[1] <= in_valid;
      for (int stage = 2; stage <= ROUND_STAGE; stage++) valid_r[stage] <= valid_r[stage-1];
      tag_r[2] <= sel;
      for (int stage = 3; stage < ROUND_STAGE; stage++) tag_r[stage] <= tag_r[stage-1];
      strobe_r <= in_strobe;
    end
  end

  always_ff @(posedge i_clk) begin
    x_r[1] <= (in_valid && i_rst_n) ? in_pair : '0;
    for (int stage = 2; stage <= WINDOW_STAGE; stage++) x_r[stage] <= x_r[stage-1];
  end

  assign o_tap = '{valid: valid_r[1], slot: strobe_r, pair: x_r[1]};

  // magnitude
  mag_t mag[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_cordic
    ozk_cordic_mag u_cordic_mag (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_sample(x_r[1][lane]),
        .o_mag   (mag[lane])
    );
  end

  // tap line
  iq_t  window_x  [TAP_SAMPLES];
  mag_t window_mag[TAP_SAMPLES];

  ozk_tap_line u_tap_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[WINDOW_STAGE]),
      .i_pair (x_r[WINDOW_STAGE]),
      .i_mag  (mag),
      .o_x    (window_x),
      .o_mag  (window_mag)
  );

  // bypass pairs
  // The tap line history already holds the pairs of the stages after the
  // window, so the bypass copy resumes from its deepest full pair.
  pair_t bypass_r[HISTORY_STAGE+1:ROUND_STAGE-1];

  always_ff @(posedge i_clk) begin
    bypass_r[HISTORY_STAGE+1] <= {window_x[2*DEEPEST_PAIR], window_x[2*DEEPEST_PAIR+1]};
    for (int stage = HISTORY_STAGE + 2; stage < ROUND_STAGE; stage++) begin
      bypass_r[stage] <= bypass_r[stage-1];
    end
  end

  // branches
  logic signed [PRODUCT_W-1:0] product_i[BRANCHES][LANES];
  logic signed [PRODUCT_W-1:0] product_q[BRANCHES][LANES];
  lut_entry_t branch_rd_data[BRANCHES];

  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch
    logic write_enable;

    assign write_enable = i_lut_wr.valid && (i_lut_wr.branch == BRANCH_W'(branch));

    ozk_lut_branch u_lut_branch (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_cfg      (i_branch_cfg[branch]),
        .i_tag      (tag_r[WINDOW_STAGE+1]),
        .i_x        (window_x),
        .i_mag      (window_mag),
        .i_wr_en    (write_enable),
        .i_wr_bank  (i_lut_wr.bank),
        .i_wr_node  (i_lut_wr.node),
        .i_wr_data  (i_lut_wr.data),
        .i_rd_bank  (i_lut_rd_bank),
        .i_rd_node  (i_lut_rd_node),
        .o_rd_data  (branch_rd_data[branch]),
        .o_product_i(product_i[branch]),
        .o_product_q(product_q[branch])
    );
  end

  // adder trees, the rounding constant rides in as one more term
  logic signed [SUM_W-1:0] sum_i[LANES];
  logic signed [SUM_W-1:0] sum_q[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_tree
    logic signed [PRODUCT_W-1:0] terms_i[TREE_TERMS];
    logic signed [PRODUCT_W-1:0] terms_q[TREE_TERMS];

    for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_term
      assign terms_i[branch] = product_i[branch][lane];
      assign terms_q[branch] = product_q[branch][lane];
    end
    assign terms_i[BRANCHES] = ROUND_TERM;
    assign terms_q[BRANCHES] = ROUND_TERM;

    ozk_adder_tree #(
        .TERMS (TREE_TERMS),
        .IN_W  (PRODUCT_W),
        .LEVELS(TREE_LEVELS)
    ) u_tree_i (
        .i_clk  (i_clk),
        .i_terms(terms_i),
        .o_sum  (sum_i[lane])
    );

    ozk_adder_tree #(
        .TERMS (TREE_TERMS),
        .IN_W  (PRODUCT_W),
        .LEVELS(TREE_LEVELS)
    ) u_tree_q (
        .i_clk  (i_clk),
        .i_terms(terms_q),
        .o_sum  (sum_q[lane])
    );
  end

  // scale, saturate and pick bypass
  function automatic sample_t saturate(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-LUT_FRAC_BITS-1:0] scaled;
    sample_t result;
    scaled = (SUM_W - LUT_FRAC_BITS)'(sum >>> LUT_FRAC_BITS);
    if (32'(scaled) > SAMPLE_MAX) result = sample_t'(SAMPLE_MAX);
    else if (32'(scaled) < SAMPLE_MIN) result = sample_t'(SAMPLE_MIN);
    else result = scaled[SAMPLE_W-1:0];
    return result;
  endfunction

  pair_t dpd_pair;
  pair_t y_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      dpd_pair[lane].i = saturate(sum_i[lane]);
      dpd_pair[lane].q = saturate(sum_q[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    y_r <= (tag_r[ROUND_STAGE-1] == SEL_BYPASS) ? bypass_r[ROUND_STAGE-1] : dpd_pair;
  end

  // peak limiter and output register
  ozk_peak_limiter u_peak_limiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (valid_r[ROUND_STAGE]),
      .i_pair     (y_r),
      .i_limit    (i_peak_limit),
      .o_valid    (o_dac_valid),
      .o_pair     (o_dac_pair),
      .o_guard_hit(o_guard_hit)
  );

  // lut read port
  lut_entry_t rd_data;

  always_comb begin
    rd_data = '0;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      if (i_lut_rd_branch == BRANCH_W'(branch)) rd_data = branch_rd_data[branch];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lut_rd_en) o_lut_rd_data <= rd_data;
  end

`ifndef SYNTHESIS
  // tags and valid bits of the pairs in flight, index is the stage number
  sel_e flight_tag_r[2:ACT_LATENCY];
  logic flight_valid_r[1:ACT_LATENCY];
  int unsigned clocks_since_reset_r;
  logic [1:0] bank_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 2; stage <= ACT_LATENCY; stage++) flight_tag_r[stage] <= SEL_BYPASS;
      for (int stage = 1; stage <= ACT_LATENCY; stage++) flight_valid_r[stage] <= 1'b0;
      clocks_since_reset_r <= 0;
    end else begin
      flight_tag_r[2]   <= sel;
      flight_valid_r[1] <= in_valid;
      for (int stage = 3; stage <= ACT_LATENCY; stage++) begin
        flight_tag_r[stage] <= flight_tag_r[stage-1];
      end
      for (int stage = 2; stage <= ACT_LATENCY; stage++) begin
        flight_valid_r[stage] <= flight_valid_r[stage-1];
      end
      if (clocks_since_reset_r < ACT_LATENCY) clocks_since_reset_r <= clocks_since_reset_r + 1;
    end
  end

  always_comb begin
    bank_busy[0] = (sel == SEL_BANK0);
    bank_busy[1] = (sel == SEL_BANK1);
    for (int stage = 2; stage <= ACT_LATENCY; stage++) begin
      if (flight_tag_r[stage] == SEL_BANK0) bank_busy[0] = 1'b1;
      if (flight_tag_r[stage] == SEL_BANK1) bank_busy[1] = 1'b1;
    end
  end

  a_shadow_write_idle_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lut_wr.valid |-> !bank_busy[i_lut_wr.bank]);

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dac_valid == flight_valid_r[ACT_LATENCY]);

  a_zero_when_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_dac_valid |-> o_dac_pair == '0);

  a_tap_zero_when_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_tap.valid |-> o_tap.pair == '0 && !o_tap.slot);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_tree_check
    logic signed [SUM_W-1:0] reference_i;
    logic signed [SUM_W-1:0] reference_q;
    logic signed [SUM_W-1:0] reference_i_r[TREE_LEVELS];
    logic signed [SUM_W-1:0] reference_q_r[TREE_LEVELS];

    always_comb begin
      reference_i = SUM_W'(ROUND_TERM);
      reference_q = SUM_W'(ROUND_TERM);
      for (int branch = 0; branch < BRANCHES; branch++) begin
        reference_i += SUM_W'(product_i[branch][lane]);
        reference_q += SUM_W'(product_q[branch][lane]);
      end
    end

    always_ff @(posedge i_clk) begin
      reference_i_r[0] <= reference_i;
      reference_q_r[0] <= reference_q;
      for (int level = 1; level < TREE_LEVELS; level++) begin
        reference_i_r[level] <= reference_i_r[level-1];
        reference_q_r[level] <= reference_q_r[level-1];
      end
    end

    a_tree_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clocks_since_reset_r >= TREE_LEVELS |->
        sum_i[lane] == reference_i_r[TREE_LEVELS-1] && sum_q[lane] == reference_q_r[TREE_LEVELS-1]);
  end
`endif

endmodule
