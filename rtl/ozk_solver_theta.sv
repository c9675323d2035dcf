module ozk_solver_theta
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_idle,
    input logic               i_track_load,
    input logic               i_out_read,
    input logic [COEFF_W-1:0] i_position,

    output logic               o_theta_rd_req,
    output logic [COEFF_W-1:0] o_theta_rd_index,
    input  logic               i_theta_rd_gnt,
    input  logic               i_theta_rd_valid,

    output logic [COEFF_W-1:0] o_out_index
);

  // live theta reads, one outstanding
  logic wait_r;
  logic [COEFF_W-1:0] index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_idle) begin
      index_r <= '0;
      wait_r  <= 1'b0;
    end else if (o_theta_rd_req && i_theta_rd_gnt) begin
      wait_r <= 1'b1;
    end else if (i_track_load && i_theta_rd_valid) begin
      wait_r  <= 1'b0;
      index_r <= index_r + 1'b1;
    end
  end

  assign o_theta_rd_req   = i_track_load && !wait_r;
  assign o_theta_rd_index = index_r;

  // theta output index, taken with its store read
  logic [COEFF_W-1:0] out_index_r;

  always_ff @(posedge i_clk) begin
    if (i_out_read) out_index_r <= i_position;
  end

  assign o_out_index = out_index_r;

`ifndef SYNTHESIS
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_theta_rd_req && !i_theta_rd_gnt |=> o_theta_rd_req && $stable(
      index_r
  ));

  a_data_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_theta_rd_valid |-> wait_r);
`endif

endmodule
