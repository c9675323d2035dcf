module ozk_tb_solver_stores
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                            i_start,
    input logic                            i_busy,
    input logic                            i_mode,
    input logic  [$bits(solver_cfg_t)-1:0] i_cfg,
    input logic  [ COL_SHIFT_W*COEFFS-1:0] i_col_shift,
    input logic                            i_gram_we,
    input logic  [        GRAM_ADDR_W-1:0] i_gram_addr,
    input logic  [     $bits(cfp32_t)-1:0] i_gram_wdata,
    input logic                            i_theta_rd_valid,
    input logic  [     $bits(cfp32_t)-1:0] i_theta_rd_data,
    input logic                            i_done,
    input logic                            i_fail,
    input logic  [       $bits(err_e)-1:0] i_err,
    input fp32_t                           i_cond_estimate,
    input fp32_t                           i_theta_norm
);

  // copy of the store as the correlator wrote it
  logic [$bits(cfp32_t)-1:0] store[GRAM_DEPTH];
  col_shift_t shift;
  int solves = 0;
  int fd = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && i_gram_we && !i_busy) store[i_gram_addr] <= i_gram_wdata;
  end

  // one file per solve: job, exponents, store, live theta and outcome
  always @(posedge i_clk) begin
    if (i_rst_n && i_start && !i_busy) begin
      fd = $fopen($sformatf("solver_store_%0d.txt", solves), "w");
      if (fd == 0) $fatal(1, "cannot open the solver store file");
      solves++;
      $fwrite(fd, "mode %0d\ncfg %032x\n", i_mode, i_cfg);
      for (int j = 0; j < COEFFS; j++) begin
        shift = i_col_shift[COL_SHIFT_W*j+:COL_SHIFT_W];
        $fwrite(fd, "shift %0d %0d\n", j, shift);
      end
      for (int address = 0; address < GRAM_DEPTH; address++) begin
        $fwrite(fd, "store %0d %016x\n", address, store[address]);
      end
    end
    if (fd != 0 && i_theta_rd_valid) $fwrite(fd, "live %016x\n", i_theta_rd_data);
    if (fd != 0 && (i_done || i_fail)) begin
      $fwrite(fd, "end %0d %0d %08x %08x\n", i_done, i_err, i_cond_estimate, i_theta_norm);
      $fclose(fd);
      fd = 0;
    end
  end

endmodule

bind ozk_solver ozk_tb_solver_stores u_stores (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_start         (i_start),
    .i_busy          (o_busy),
    .i_mode          (i_mode),
    .i_cfg           (i_cfg),
    .i_col_shift     (i_col_shift),
    .i_gram_we       (i_gram_we),
    .i_gram_addr     (i_gram_addr),
    .i_gram_wdata    (i_gram_wdata),
    .i_theta_rd_valid(i_theta_rd_valid),
    .i_theta_rd_data (i_theta_rd_data),
    .i_done          (o_done),
    .i_fail          (o_fail),
    .i_err           (o_err),
    .i_cond_estimate (o_cond_estimate),
    .i_theta_norm    (o_theta_norm)
);
