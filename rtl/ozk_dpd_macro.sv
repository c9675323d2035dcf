module ozk_dpd_macro
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [MACRO_CHAINS-1:0] i_tx_valid,
    input  logic  [MACRO_CHAINS-1:0] i_tx_slot,
    input  pair_t [MACRO_CHAINS-1:0] i_tx_pair,
    output logic  [MACRO_CHAINS-1:0] o_dac_valid,
    output pair_t [MACRO_CHAINS-1:0] o_dac_pair,

    input logic i_orx_valid,
    input logic [4*MACRO_ORX_WIDTH-1:0] i_orx_pair,
    input logic [1:0] i_orx_over,
    output logic [1:0] o_orx_sel,

    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [15:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [3:0] i_pstrb,
    input logic [2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,
    output logic o_irq
);

  ozk_dpd #(
      .CHAINS   (MACRO_CHAINS),
      .BRANCHES (MACRO_BRANCHES),
      .ORX_WIDTH(MACRO_ORX_WIDTH)
  ) u_dpd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tx_valid (i_tx_valid),
      .i_tx_slot  (i_tx_slot),
      .i_tx_pair  (i_tx_pair),
      .o_dac_valid(o_dac_valid),
      .o_dac_pair (o_dac_pair),
      .i_orx_valid(i_orx_valid),
      .i_orx_pair (i_orx_pair),
      .i_orx_over (i_orx_over),
      .o_orx_sel  (o_orx_sel),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .i_pprot    (i_pprot),
      .o_prdata   (o_prdata),
      .o_pready   (o_pready),
      .o_pslverr  (o_pslverr),
      .o_irq      (o_irq)
  );

endmodule
