module ozk_obs_steer
  import ozk_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_steer_req,
    input  logic [CHAIN_W-1:0] i_steer_chain,
    input  logic [       15:0] i_settle,
    output logic [CHAIN_W-1:0] o_orx_sel,
    output logic               o_steer_ready
);

  logic [CHAIN_W-1:0] sel_r;
  logic [15:0] settle_r;
  logic ready_r;

  // the receiver is not trusted after reset until a first steer has settled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r <= '0;
      settle_r <= '0;
      ready_r <= 1'b0;
    end else if (i_steer_req && (i_steer_chain != sel_r || !ready_r && settle_r == '0)) begin
      sel_r <= i_steer_chain;
      settle_r <= i_settle;
      ready_r <= i_settle == '0;
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 16'd1;
      ready_r  <= settle_r == 16'd1;
    end
  end

  assign o_orx_sel = sel_r;
  assign o_steer_ready = ready_r;

`ifndef SYNTHESIS
  // low in the first clock out of reset, whose $past values predate the reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  a_ready_after_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_steer_ready |-> settle_r == '0);

  // a zero settle count moves the selection without dropping ready
  a_sel_stable_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_valid_r && o_steer_ready && $past(
      o_steer_ready
  ) && !$stable(
      o_orx_sel
  ) |-> $past(
      i_settle
  ) == '0);
`endif

endmodule
