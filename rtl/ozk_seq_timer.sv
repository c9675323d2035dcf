module ozk_seq_timer
  import ozk_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [31:0] i_interval,
    input logic i_auto_track,
    input logic i_auto_monitor,
    input logic [CHAINS-1:0] i_chains,
    input logic [CHAINS-1:0] i_known,
    input bank_status_t [CHAINS-1:0] i_bank_status,
    input logic i_ref_pending,
    output logic o_visit,
    output logic [CHAIN_W-1:0] o_visit_chain,
    output job_e o_visit_job
);

  logic enable;
  logic [31:0] count_r;
  logic [CHAIN_W-1:0] last_r;
  logic visit_r;
  logic [CHAIN_W-1:0] visit_chain_r;
  logic expired;
  logic found;
  logic [CHAIN_W-1:0] next_chain;

  assign enable  = i_auto_track || i_auto_monitor;
  assign expired = enable && i_interval != '0 && count_r >= i_interval - 1;

  // next enabled chain after the last one visited
  always_comb begin
    found = 1'b0;
    next_chain = last_r;
    for (int step = 1; step <= CHAINS; step++) begin
      int candidate;
      candidate = int'(last_r) + step;
      if (candidate >= CHAINS) candidate = candidate - CHAINS;
      if (!found && i_chains[candidate]) begin
        found = 1'b1;
        next_chain = CHAIN_W'(candidate);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      last_r <= CHAIN_W'(CHAINS - 1);
      visit_r <= 1'b0;
      visit_chain_r <= '0;
    end else begin
      visit_r <= 1'b0;
      if (!enable || expired) begin
        count_r <= '0;
      end else begin
        count_r <= count_r + 1'b1;
      end
      if (expired && found) begin
        visit_r <= 1'b1;
        visit_chain_r <= next_chain;
        last_r <= next_chain;
      end
    end
  end

  // A visit never touches a REF or shadow load that software has not used yet.
  /* verilator lint_off UNUSEDSIGNAL */
  // live bank, theta-valid flags and shadow owner only
  bank_status_t status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic known;
  logic track;
  logic monitor;

  always_comb begin
    status = i_bank_status[0];
    known  = 1'b0;
    for (int c = 0; c < CHAINS; c++) begin
      if (visit_chain_r == CHAIN_W'(c)) begin
        status = i_bank_status[c];
        known  = i_known[c];
      end
    end
  end

  assign track = i_auto_track && known && !i_ref_pending &&
      status.live != SEL_BYPASS && status.theta_valid[status.live == SEL_BANK1] &&
      status.owner[status.shadow] != OWNER_APB;
  assign monitor = i_auto_monitor && known && !i_ref_pending;

  assign o_visit = visit_r && (track || monitor);
  assign o_visit_chain = visit_chain_r;
  assign o_visit_job = track ? JOB_TRACK : JOB_MONITOR;

`ifndef SYNTHESIS
  // low in the first clock out of reset, whose $past values predate the reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  a_visit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_visit |-> int'(o_visit_chain) < CHAINS);

  a_visit_after_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_valid_r && o_visit |-> $past(
      expired && found
  ));
`endif

endmodule
