module ozk_select_ctrl
  import ozk_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_strobe,
    input  logic        i_arm,
    input  sel_e        i_arm_sel,
    input  logic        i_arm_now,
    input  logic        i_withdraw,
    input  logic [31:0] i_strobe_timeout,
    output sel_e        o_sel,
    output logic        o_ack,
    output logic        o_timeout_hit,
    output logic        o_armed,
    output logic        o_drain
);

  localparam int TIMEOUT_W = 32;
  localparam int DRAIN_CLOCKS = ACT_LATENCY + 4;
  localparam int DRAIN_W = $clog2(DRAIN_CLOCKS + 1);

  sel_e sel_r;
  sel_e target_r;
  logic armed_r;
  logic now_r;
  logic [TIMEOUT_W-1:0] elapsed_r;
  logic [DRAIN_W-1:0] drain_r;
  logic ack_r;
  logic timeout_hit_r;

  // apply decision
  logic timed_out;
  logic apply_strobe;
  logic apply_timeout;
  logic apply_now;
  logic apply;
  logic withdraw;

  assign timed_out = (i_strobe_timeout != '0) && (elapsed_r >= i_strobe_timeout);
  assign apply_strobe = armed_r && i_strobe;
  assign apply_timeout = armed_r && timed_out;
  assign apply_now = armed_r && now_r;
  assign apply = apply_strobe || apply_timeout || apply_now;
  assign withdraw = i_withdraw && armed_r && !apply && !i_arm;

  // A new arm replaces a pending one and restarts its timeout. A withdraw
  // loses to an apply in the same clock, because that change has already
  // reached the input stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r         <= SEL_BYPASS;
      target_r      <= SEL_BYPASS;
      armed_r       <= 1'b0;
      now_r         <= 1'b0;
      elapsed_r     <= '0;
      drain_r       <= '0;
      ack_r         <= 1'b0;
      timeout_hit_r <= 1'b0;
    end else begin
      if (apply) sel_r <= target_r;

      if (i_arm) begin
        armed_r   <= 1'b1;
        target_r  <= i_arm_sel;
        now_r     <= i_arm_now;
        elapsed_r <= '0;
      end else if (apply || withdraw) begin
        armed_r <= 1'b0;
      end else if (armed_r && elapsed_r != '1) begin
        elapsed_r <= elapsed_r + 1'b1;
      end

      if (apply) drain_r <= DRAIN_W'(DRAIN_CLOCKS);
      else if (drain_r != '0) drain_r <= drain_r - 1'b1;

      ack_r         <= apply;
      timeout_hit_r <= apply_timeout;
    end
  end

  assign o_sel = sel_r;
  assign o_ack = ack_r;
  assign o_timeout_hit = timeout_hit_r;
  assign o_armed = armed_r;
  assign o_drain = (drain_r != '0);

  // verilog_format: off
`ifndef SYNTHESIS
  // low in the first clock out of reset, whose $past values predate the reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  a_tag_changes_at_strobe_or_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && $changed(o_sel) |-> o_ack && ($past(i_strobe) || o_timeout_hit || $past(now_r)));

  a_ack_follows_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && o_ack |-> $past(o_armed) && (!o_armed || $past(i_arm)));

  a_ack_one_clock_per_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && $past(past_valid_r) && o_ack && $past(o_ack) |-> $past(i_arm, 2));

  a_timeout_needs_a_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && o_timeout_hit |-> o_ack && $past(i_strobe_timeout) != '0);

  a_ack_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && o_ack |-> o_sel == $past(target_r));

  a_drain_after_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ack |-> o_drain && drain_r == DRAIN_W'(DRAIN_CLOCKS));

  a_tag_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sel inside {SEL_BYPASS, SEL_BANK0, SEL_BANK1});

  a_withdraw_keeps_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_withdraw && !apply |=> $stable(o_sel) && !o_ack);

  a_withdraw_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_withdraw && !i_arm |=> !o_armed);

  a_now_applies_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arm && i_arm_now |=> apply);
`endif
// verilog_format: on

endmodule
