module ozk_bin_slope
  import ozk_pkg::*;
#(
    parameter int CHAINS = SMALL_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_job_en,
    input logic i_job_we,
    input logic [CHAIN_W-1:0] i_job_chain,
    input logic i_job_bank,
    input logic [NODE_W-1:0] i_job_node,
    input logic [BIN_SLOPE_W-1:0] i_job_wdata,
    input logic i_job_complete,
    output logic [BIN_SLOPE_W-1:0] o_rdata,

    input logic i_apb_rd,
    input logic i_apb_wr,
    input logic [CHAIN_W-1:0] i_apb_chain,
    input logic i_apb_bank,
    input logic [NODE_W-1:0] i_apb_node,
    input logic [BIN_SLOPE_W-1:0] i_apb_wdata,

    input bank_status_t [CHAINS-1:0] i_bank_status,
    input logic i_discard,
    input logic i_config_clear,
    input logic [CHAIN_W-1:0] i_config_chain,

    output logic [CHAINS-1:0][1:0] o_valid
);

  localparam int BANKS = 2;

  // APB writes are registered, so the APB decode does not reach the RAMs
  logic apb_wr_r;
  logic [CHAIN_W-1:0] apb_chain_r;
  logic apb_bank_r;
  logic [NODE_W-1:0] apb_node_r;
  logic [BIN_SLOPE_W-1:0] apb_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_wr_r <= 1'b0;
    end else begin
      apb_wr_r <= i_apb_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_apb_wr) begin
      apb_chain_r <= i_apb_chain;
      apb_bank_r  <= i_apb_bank;
      apb_node_r  <= i_apb_node;
      apb_wdata_r <= i_apb_wdata;
    end
  end

  // tables, one RAM per chain and bank so APB never waits for the bin fitter
  logic [BIN_SLOPE_W-1:0] table_rdata[CHAINS][BANKS];
  logic [CHAIN_W-1:0] read_chain_r;
  logic read_bank_r;

  for (genvar c = 0; c < CHAINS; c++) begin : g_chain
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic job_here;
      logic write_here;
      logic read_here;

      assign job_here   = i_job_en && i_job_chain == CHAIN_W'(c) && i_job_bank == 1'(b);
      assign write_here = apb_wr_r && apb_chain_r == CHAIN_W'(c) && apb_bank_r == 1'(b);
      assign read_here  = i_apb_rd && i_apb_chain == CHAIN_W'(c) && i_apb_bank == 1'(b);

      ozk_ram_sp #(
          .DEPTH(LUT_NODES),
          .WIDTH(BIN_SLOPE_W)
      ) u_table (
          .i_clk  (i_clk),
          .i_en   (job_here || write_here || read_here),
          .i_we   (job_here ? i_job_we : write_here),
          .i_addr (job_here ? i_job_node : (write_here ? apb_node_r : i_apb_node)),
          .i_wdata(job_here ? i_job_wdata : apb_wdata_r),
          .o_rdata(table_rdata[c][b])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_en && !i_job_we) begin
      read_chain_r <= i_job_chain;
      read_bank_r  <= i_job_bank;
    end else if (i_apb_rd) begin
      read_chain_r <= i_apb_chain;
      read_bank_r  <= i_apb_bank;
    end
  end

  always_comb begin
    o_rdata = table_rdata[0][0];
    for (int c = 0; c < CHAINS; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (read_chain_r == CHAIN_W'(c) && read_bank_r == 1'(b)) o_rdata = table_rdata[c][b];
      end
    end
  end

  // valid flags and APB loads
  // An APB load of the shadow table is open from its first slope write, or
  // from the clock the bank manager shows an APB load begun with a LUT or
  // theta write, until a job takes the bank, the shadow flips or the bank is
  // emptied. The table is valid once every node was written in that load.
  logic [CHAINS-1:0][BANKS-1:0] valid_r, valid_nxt;
  logic [CHAINS-1:0] loading_r, loading_nxt;
  logic [CHAINS-1:0][LUT_NODES-1:0] written_r, written_nxt;
  logic [CHAINS-1:0] shadow_r;

  always_comb begin
    valid_nxt   = valid_r;
    loading_nxt = loading_r;
    written_nxt = written_r;

    for (int c = 0; c < CHAINS; c++) begin
      logic shadow;
      owner_e owner;
      logic [LUT_NODES-1:0] node_bit;

      shadow = i_bank_status[c].shadow;
      owner = i_bank_status[c].owner[shadow];
      node_bit = LUT_NODES'(1) << apb_node_r;

      // load boundaries
      if (shadow != shadow_r[c] || owner == OWNER_JOB) begin
        loading_nxt[c] = 1'b0;
      end else if (owner == OWNER_APB && !loading_r[c]) begin
        loading_nxt[c] = 1'b1;
        written_nxt[c] = '0;
        valid_nxt[c][shadow] = 1'b0;
      end

      if (apb_wr_r && apb_chain_r == CHAIN_W'(c)) begin
        written_nxt[c] = (loading_nxt[c] ? written_nxt[c] : '0) | node_bit;
        loading_nxt[c] = 1'b1;
        valid_nxt[c][shadow] = &written_nxt[c];
      end

      // bin fitter jobs
      for (int b = 0; b < BANKS; b++) begin
        if (i_job_chain == CHAIN_W'(c) && i_job_bank == 1'(b)) begin
          if (i_job_en && i_job_we) valid_nxt[c][b] = 1'b0;
          if (i_job_complete) valid_nxt[c][b] = 1'b1;
        end
      end

      // emptied banks
      if (i_discard && i_config_chain == CHAIN_W'(c)) begin
        valid_nxt[c][shadow] = 1'b0;
        loading_nxt[c] = 1'b0;
      end
      if (i_config_clear && i_config_chain == CHAIN_W'(c)) begin
        valid_nxt[c]   = '0;
        loading_nxt[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      loading_r <= '0;
      written_r <= '0;
      shadow_r  <= '0;
    end else begin
      valid_r   <= valid_nxt;
      loading_r <= loading_nxt;
      written_r <= written_nxt;
      for (int c = 0; c < CHAINS; c++) begin
        shadow_r[c] <= i_bank_status[c].shadow;
      end
    end
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_apb_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_rd |-> !i_job_en && !apb_wr_r);

  a_apb_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_apb_rd && i_apb_wr));

  a_apb_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_wr_r && i_job_en |-> apb_chain_r != i_job_chain || apb_bank_r != i_job_bank);

  a_apb_write_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_wr |-> int'(i_apb_chain) < CHAINS && i_apb_bank == i_bank_status[i_apb_chain].shadow);

  a_apb_shadow_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_wr_r |-> apb_bank_r == i_bank_status[apb_chain_r].shadow);

  a_complete_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_job_complete && i_job_en));
  // verilog_format: on
`endif

endmodule
