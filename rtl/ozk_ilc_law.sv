module ozk_ilc_law
  import ozk_pkg::*;
#(
    parameter int TAG_W = 1,
    localparam int LIMIT_W = MAG_W + 1,
    localparam int ENERGY_W = 2 * ADAPT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic i_gain_law,
    input logic i_clip,
    input logic [STEP_W-1:0] i_gamma,
    input logic [STEP_W-1:0] i_beta,
    input logic [ENERGY_W-1:0] i_threshold_sq,
    input logic [LIMIT_W-1:0] i_limit,
    input logic [ENERGY_W-1:0] i_limit_sq,

    input logic i_valid,
    input logic [TAG_W-1:0] i_tag,
    input adapt_pair_t i_error,
    input adapt_pair_t i_play,
    input adapt_pair_t i_obs,

    output logic o_valid,
    output logic [TAG_W-1:0] o_tag,
    output adapt_pair_t o_sample
);

  localparam int LANES = 2;
  localparam int DELTA_W = ADAPT_W + 1;
  localparam int STEP_SHIFT = 13;
  localparam int LINEAR_PRODUCT_W = ADAPT_W + STEP_W + 1;
  localparam int SUM_W = ADAPT_W + 2;
  localparam int SAMPLE_MAX = 2 ** (ADAPT_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (ADAPT_W - 1));
  localparam int DELTA_MAX = 2 ** (DELTA_W - 1) - 1;
  localparam int DELTA_MIN = -(2 ** (DELTA_W - 1));

  typedef logic signed [LINEAR_PRODUCT_W-1:0] linear_product_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ADAPT_W-1:0] sample_t;

  localparam linear_product_t STEP_ROUND = linear_product_t'(1 << (STEP_SHIFT - 1));

  let saturate_delta(value) =
      delta_t'(value > linear_product_t'(DELTA_MAX) ? linear_product_t'(DELTA_MAX) :
               value < linear_product_t'(DELTA_MIN) ? linear_product_t'(DELTA_MIN) : value);
      let round_step(value) = saturate_delta(
      (value + STEP_ROUND) >>> STEP_SHIFT
  ); let saturate_sample(value) =
      sample_t'(value > sum_t'(SAMPLE_MAX) ? sum_t'(SAMPLE_MAX) :
                value < sum_t'(SAMPLE_MIN) ? sum_t'(SAMPLE_MIN) : value);

  // control travels with lane 0
  localparam int GAIN_SIDE_W = TAG_W + 2 * ADAPT_W + 2 * DELTA_W;
  localparam int CLIP_SIDE_W = TAG_W;

  adapt_pair_t clipped;
  logic [LANES-1:0] clip_valid;
  logic [TAG_W-1:0] clip_tag[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // linear step
    linear_product_t linear_i_r;
    linear_product_t linear_q_r;
    adapt_iq_t error_1_r;
    adapt_iq_t play_1_r;
    adapt_iq_t obs_1_r;
    logic valid_1_r;
    logic [TAG_W-1:0] tag_1_r;

    always_ff @(posedge i_clk) begin
      linear_i_r <= i_error[lane].i * $signed({1'b0, i_gamma});
      linear_q_r <= i_error[lane].q * $signed({1'b0, i_gamma});
      error_1_r  <= i_error[lane];
      play_1_r   <= i_play[lane];
      obs_1_r    <= i_obs[lane];
      tag_1_r    <= i_tag;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) valid_1_r <= 1'b0;
      else valid_1_r <= i_valid;
    end

    delta_t linear_delta_i_r;
    delta_t linear_delta_q_r;
    adapt_iq_t error_2_r;
    adapt_iq_t play_2_r;
    adapt_iq_t obs_2_r;
    logic valid_2_r;
    logic [TAG_W-1:0] tag_2_r;

    always_ff @(posedge i_clk) begin
      linear_delta_i_r <= round_step(linear_i_r);
      linear_delta_q_r <= round_step(linear_q_r);
      error_2_r <= error_1_r;
      play_2_r <= play_1_r;
      obs_2_r <= obs_1_r;
      tag_2_r <= tag_1_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) valid_2_r <= 1'b0;
      else valid_2_r <= valid_1_r;
    end

    // gain law beside the delayed linear result
    delta_t gain_delta_i;
    delta_t gain_delta_q;
    logic low;
    logic valid_3;
    logic [TAG_W-1:0] tag_3;
    adapt_iq_t play_3;
    delta_t linear_delta_i_3;
    delta_t linear_delta_q_3;

    ozk_ilc_gain #(
        .SIDE_W(GAIN_SIDE_W)
    ) u_gain (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_flush       (i_flush),
        .i_beta        (i_beta),
        .i_threshold_sq(i_threshold_sq),
        .i_valid       (valid_2_r),
        .i_error       (error_2_r),
        .i_play        (play_2_r),
        .i_obs         (obs_2_r),
        .i_side        ({tag_2_r, play_2_r, linear_delta_i_r, linear_delta_q_r}),
        .o_valid       (valid_3),
        .o_delta_i     (gain_delta_i),
        .o_delta_q     (gain_delta_q),
        .o_low         (low),
        .o_side        ({tag_3, play_3, linear_delta_i_3, linear_delta_q_3})
    );

    // select the law and add
    adapt_iq_t next_r;
    logic valid_4_r;
    logic [TAG_W-1:0] tag_4_r;

    always_ff @(posedge i_clk) begin
      if (i_gain_law && !low) begin
        next_r.i <= saturate_sample(sum_t'(play_3.i) + sum_t'(gain_delta_i));
        next_r.q <= saturate_sample(sum_t'(play_3.q) + sum_t'(gain_delta_q));
      end else begin
        next_r.i <= saturate_sample(sum_t'(play_3.i) + sum_t'(linear_delta_i_3));
        next_r.q <= saturate_sample(sum_t'(play_3.q) + sum_t'(linear_delta_q_3));
      end
      tag_4_r <= tag_3;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) valid_4_r <= 1'b0;
      else valid_4_r <= valid_3;
    end

    // clip
    ozk_ilc_clip #(
        .SIDE_W(CLIP_SIDE_W)
    ) u_clip (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_flush   (i_flush),
        .i_enable  (i_clip),
        .i_limit   (i_limit),
        .i_limit_sq(i_limit_sq),
        .i_valid   (valid_4_r),
        .i_sample  (next_r),
        .i_side    (tag_4_r),
        .o_valid   (clip_valid[lane]),
        .o_sample  (clipped[lane]),
        .o_side    (clip_tag[lane])
    );

  end

  logic valid_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_out_r <= 1'b0;
    else valid_out_r <= clip_valid[0];
  end

  always_ff @(posedge i_clk) begin
    o_sample <= clipped;
    o_tag <= clip_tag[0];
  end

  assign o_valid = valid_out_r;

`ifndef SYNTHESIS
  // both lanes carry the same valid
  property p_lanes_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) clip_valid[0] == clip_valid[1];
  endproperty
  a_lanes_aligned :
  assert property (p_lanes_aligned);
`endif

endmodule
