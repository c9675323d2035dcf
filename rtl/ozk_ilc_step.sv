module ozk_ilc_step
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_valid,
    input loop_gain_t i_jmin,
    input loop_gain_t i_jmax,
    input logic [STEP_W-1:0] i_init_gain,

    output logic [STEP_W-1:0] o_step,
    output logic o_valid,
    output logic o_known,
    output logic o_busy
);

  localparam int SUM_W = LOOP_GAIN_W + 1;
  localparam int NUMERATOR_SHIFT = 1 + LOOP_GAIN_FRAC_BITS;
  localparam int NUM_W = STEP_W + NUMERATOR_SHIFT;
  localparam logic [STEP_W-1:0] STEP_MAX = '1;

  // gain sum and init gain
  logic [ SUM_W-1:0] sum_r;
  logic [STEP_W-1:0] init_gain_r;
  logic [ NUM_W-1:0] numerator;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      sum_r <= SUM_W'(i_jmin) + SUM_W'(i_jmax);
      init_gain_r <= i_init_gain;
    end
  end

  // The measured gains are relative to u(1) = init_gain * yd, so the loop
  // gains are Jmin and Jmax over the init gain. 2 * init_gain / (Jmin + Jmax)
  // in Q3.13 is init_gain << 13 over the Q4.12 sum.
  assign numerator = {init_gain_r, NUMERATOR_SHIFT'(0)};

  logic divide_start;
  logic divide_busy;
  logic divide_done;
  logic [NUM_W-1:0] quotient;
  logic pending_r;
  logic wanted_r;

  assign divide_start = pending_r && !divide_busy;

  // verilator lint_off PINCONNECTEMPTY
  // a zero sum gives an all-ones quotient, which saturates, and the remainder is not used
  ozk_seq_div #(
      .NUM_W(NUM_W),
      .DEN_W(SUM_W)
  ) u_divide (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (divide_start),
      .i_dividend   (numerator),
      .i_divisor    (sum_r),
      .o_busy       (divide_busy),
      .o_done       (divide_done),
      .o_quotient   (quotient),
      .o_remainder  (),
      .o_div_by_zero()
  );
  // verilator lint_on PINCONNECTEMPTY

  // publish the latest pair only
  logic publish;

  assign publish = divide_done && wanted_r && !pending_r && !i_valid && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      wanted_r  <= 1'b0;
      o_valid   <= 1'b0;
      o_known   <= 1'b0;
    end else begin
      o_valid <= publish;
      if (publish) begin
        wanted_r <= 1'b0;
        o_known  <= 1'b1;
      end
      if (divide_start) begin
        pending_r <= 1'b0;
        wanted_r  <= 1'b1;
      end
      if (i_valid) pending_r <= 1'b1;
      if (i_clear) begin
        pending_r <= 1'b0;
        wanted_r  <= 1'b0;
        o_known   <= 1'b0;
      end
    end
  end

  // saturate to the step format
  always_ff @(posedge i_clk) begin
    if (publish) begin
      o_step <= |quotient[NUM_W-1:STEP_W] ? STEP_MAX : quotient[STEP_W-1:0];
    end
  end

  assign o_busy = pending_r || wanted_r;

`ifndef SYNTHESIS
  property p_valid_settled;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_known && !o_busy;
  endproperty
  a_valid_settled :
  assert property (p_valid_settled);
`endif

endmodule
