module ozk_tap_line
  import ozk_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  pair_t i_pair,
    input  mag_t  i_mag [2],
    output iq_t   o_x   [TAP_SAMPLES],
    output mag_t  o_mag [TAP_SAMPLES]
);

  // sample k of the window is x(n - k) for lane 1 of the current pair
  localparam int LANES = 2;

  iq_t  x_r  [LANES:TAP_SAMPLES-1];
  mag_t mag_r[LANES:TAP_SAMPLES-1];

  // newest samples, zeroed when the pair is not valid so stale pipeline
  // contents after reset never reach the history
  always_comb begin
    o_x[0]   = i_valid ? i_pair[1] : '0;
    o_x[1]   = i_valid ? i_pair[0] : '0;
    o_mag[0] = i_valid ? i_mag[1] : '0;
    o_mag[1] = i_valid ? i_mag[0] : '0;
    for (int k = LANES; k < TAP_SAMPLES; k++) begin
      o_x[k]   = x_r[k];
      o_mag[k] = mag_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = LANES; k < TAP_SAMPLES; k++) begin
        x_r[k]   <= '0;
        mag_r[k] <= '0;
      end
    end else begin
      for (int k = LANES; k < TAP_SAMPLES; k++) begin
        x_r[k]   <= o_x[k-LANES];
        mag_r[k] <= o_mag[k-LANES];
      end
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  // low in the first clock out of reset, whose $past values predate the reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  iq_t oldest_x;
  iq_t oldest_feed_x;

  assign oldest_x = x_r[TAP_SAMPLES-1];
  assign oldest_feed_x = o_x[TAP_SAMPLES-1-LANES];

  a_history_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r |-> oldest_x == $past(oldest_feed_x));

  a_history_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(!i_rst_n) |-> oldest_x == '0);

  a_invalid_is_zero :
  assert property (@(posedge i_clk)
    !i_valid |-> o_x[0] == '0 && o_x[1] == '0 && o_mag[0] == '0 && o_mag[1] == '0);
`endif
// verilog_format: on

endmodule
