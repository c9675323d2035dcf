interface ozk_tb_chain_if
  import ozk_pkg::*;
(
    input logic i_clk,
    input longint unsigned i_cycle
);

  logic  tx_valid;
  logic  tx_slot;
  pair_t tx_pair;
  logic  dac_valid;
  pair_t dac_pair;

endinterface
