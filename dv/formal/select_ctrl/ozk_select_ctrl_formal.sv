module ozk_select_ctrl_formal
  import ozk_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_strobe,
    input logic        i_arm,
    input sel_e        i_arm_sel,
    input logic        i_arm_now,
    input logic        i_withdraw,
    input logic [31:0] i_strobe_timeout
);

  localparam int AGE_W = 33;

  sel_e sel;
  logic ack;
  logic timeout_hit;
  logic armed;
  logic drain;

  ozk_select_ctrl u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_strobe        (i_strobe),
      .i_arm           (i_arm),
      .i_arm_sel       (i_arm_sel),
      .i_arm_now       (i_arm_now),
      .i_withdraw      (i_withdraw),
      .i_strobe_timeout(i_strobe_timeout),
      .o_sel           (sel),
      .o_ack           (ack),
      .o_timeout_hit   (timeout_hit),
      .o_armed         (armed),
      .o_drain         (drain)
  );

  // expected selection
  sel_e expect_sel_r;
  sel_e expect_target_r;
  logic expect_armed_r;
  logic expect_now_r;
  logic [AGE_W-1:0] age_r;
  logic expect_timeout;
  logic expect_apply;
  logic expect_withdraw;
  logic run_r;

  // age_r counts clocks since the arm clock, so a timeout T applies in clock a + T + 1
  assign expect_timeout = expect_armed_r && i_strobe_timeout != '0 && age_r > AGE_W'(i_strobe_timeout);
  assign expect_apply = expect_armed_r && (i_strobe || expect_now_r) || expect_timeout;
  assign expect_withdraw = i_withdraw && expect_armed_r && !expect_apply && !i_arm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_sel_r    <= SEL_BYPASS;
      expect_target_r <= SEL_BYPASS;
      expect_armed_r  <= 1'b0;
      expect_now_r    <= 1'b0;
      age_r           <= '0;
    end else begin
      if (expect_apply) expect_sel_r <= expect_target_r;

      if (i_arm) begin
        expect_armed_r  <= 1'b1;
        expect_target_r <= i_arm_sel;
        expect_now_r    <= i_arm_now;
        age_r           <= AGE_W'(1);
      end else if (expect_apply || expect_withdraw) begin
        expect_armed_r <= 1'b0;
      end else if (expect_armed_r && age_r <= AGE_W'(i_strobe_timeout)) begin
        age_r <= age_r + AGE_W'(1);
      end
    end
  end

  logic check;

  always_ff @(posedge i_clk) run_r <= i_rst_n;

  assign check = i_rst_n && run_r;

  // the timeout may only change while reset is asserted
  logic timeout_steady;
  logic [31:0] strobe_timeout_d_r;

  always_ff @(posedge i_clk) strobe_timeout_d_r <= i_strobe_timeout;

  assign timeout_steady = !run_r || i_strobe_timeout == strobe_timeout_d_r;

  // verilog_format: off
`ifdef FORMAL
  // history for the checks
  sel_e sel_d_r;
  sel_e expect_sel_d_r;
  sel_e expect_target_d_r;
  logic strobe_d_r;
  logic arm_d_r;
  logic armed_d_r;
  logic apply_d_r;
  logic timeout_d_r;
  logic now_d_r;
  logic unmet_withdraw_d_r;
  logic withdraw_alone_d_r;
  logic arm_now_d_r;
  logic arm_now_d2_r;
  sel_e arm_sel_d_r;
  sel_e arm_sel_d2_r;

  always_ff @(posedge i_clk) begin
    sel_d_r            <= sel;
    expect_sel_d_r     <= expect_sel_r;
    expect_target_d_r  <= expect_target_r;
    strobe_d_r         <= i_strobe;
    arm_d_r            <= i_arm;
    armed_d_r          <= expect_armed_r;
    apply_d_r          <= expect_apply;
    timeout_d_r        <= expect_timeout;
    now_d_r            <= expect_now_r;
    unmet_withdraw_d_r <= i_withdraw && !expect_apply;
    withdraw_alone_d_r <= i_withdraw && !i_arm;
    arm_now_d_r        <= i_rst_n && i_arm && i_arm_now;
    arm_now_d2_r       <= arm_now_d_r;
    arm_sel_d_r        <= i_arm_sel;
    arm_sel_d2_r       <= arm_sel_d_r;
  end

  logic tag_follows_rules;
  logic tag_changes_at_strobe;
  logic ack_once;
  logic ack_pending_only;
  logic ack_clears;
  logic same_clock_arm;
  logic timeout_flag;
  logic armed_flag;
  logic withdraw_keeps_tag;
  logic withdraw_clears;
  logic now_applies_next;

  assign tag_follows_rules = sel == expect_sel_r;
  assign tag_changes_at_strobe = sel == sel_d_r || (strobe_d_r || now_d_r) && armed_d_r ||
      timeout_d_r;
  assign ack_once = ack == apply_d_r;
  assign ack_pending_only = !ack || armed_d_r;
  assign ack_clears = !ack || arm_d_r || !armed;
  assign same_clock_arm = !(arm_d_r && strobe_d_r)
      || sel == (armed_d_r ? expect_target_d_r : expect_sel_d_r);
  assign timeout_flag = timeout_hit == timeout_d_r;
  assign armed_flag = armed == expect_armed_r;
  assign withdraw_keeps_tag = !unmet_withdraw_d_r || sel == sel_d_r && !ack;
  assign withdraw_clears = !withdraw_alone_d_r || !armed;
  assign now_applies_next = !arm_now_d2_r || ack && !timeout_hit && sel == arm_sel_d2_r;

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n) assume (timeout_steady);
  end

  always_comb begin
    if (!init_r && check) begin
      a_tag_follows_rules : assert (tag_follows_rules);
      a_tag_changes_at_strobe : assert (tag_changes_at_strobe);
      a_ack_once : assert (ack_once);
      a_ack_pending_only : assert (ack_pending_only);
      a_ack_clears : assert (ack_clears);
      a_same_clock_arm : assert (same_clock_arm);
      a_timeout_flag : assert (timeout_flag);
      a_armed_flag : assert (armed_flag);
      a_withdraw_keeps_tag : assert (withdraw_keeps_tag);
      a_withdraw_clears : assert (withdraw_clears);
      a_now_applies_next : assert (now_applies_next);
    end
  end

  // induction lemmas on the controller state
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_target_lemma : assert (!expect_armed_r || u_dut.target_r == expect_target_r);
      a_now_lemma : assert (!expect_armed_r || u_dut.now_r == expect_now_r);
      a_elapsed_lemma :
      assert (!expect_armed_r || i_strobe_timeout == '0 || AGE_W'(u_dut.elapsed_r) + AGE_W'(1) == age_r);
    end
  end
`else
  m_timeout_steady :
  assume property (@(posedge i_clk) i_rst_n |-> timeout_steady);

  a_tag_follows_rules :
  assert property (@(posedge i_clk) check |-> sel == expect_sel_r);

  a_tag_changes_at_strobe :
  assert property (@(posedge i_clk) check && $changed(sel)
    |-> $past((i_strobe || expect_now_r) && expect_armed_r || expect_timeout));

  a_ack_once :
  assert property (@(posedge i_clk) check |-> ack == $past(expect_apply));

  a_ack_pending_only :
  assert property (@(posedge i_clk) check && ack |-> $past(expect_armed_r));

  a_ack_clears :
  assert property (@(posedge i_clk) check && ack && !$past(i_arm) |-> !armed);

  a_same_clock_arm :
  assert property (@(posedge i_clk) check && $past(
      i_arm && i_strobe
  ) |-> sel == $past(
      expect_armed_r ? expect_target_r : expect_sel_r
  ));

  a_timeout_flag :
  assert property (@(posedge i_clk) check |-> timeout_hit == $past(expect_timeout));

  a_armed_flag :
  assert property (@(posedge i_clk) check |-> armed == expect_armed_r);

  a_withdraw_keeps_tag :
  assert property (@(posedge i_clk) check && $past(i_withdraw && !expect_apply)
    |-> $stable(sel) && !ack);

  a_withdraw_clears :
  assert property (@(posedge i_clk) check && $past(i_withdraw && !i_arm) |-> !armed);

  a_now_applies_next :
  assert property (@(posedge i_clk) check && $past(i_rst_n && i_arm && i_arm_now, 2)
    |-> ack && !timeout_hit && sel == $past(i_arm_sel, 2));

  a_target_lemma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    expect_armed_r |-> u_dut.target_r == expect_target_r);

  a_now_lemma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    expect_armed_r |-> u_dut.now_r == expect_now_r);

  a_elapsed_lemma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    expect_armed_r && i_strobe_timeout != '0 |-> AGE_W'(u_dut.elapsed_r) + AGE_W'(1) == age_r);
`endif
  // verilog_format: on

endmodule
