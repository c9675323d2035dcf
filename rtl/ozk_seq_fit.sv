module ozk_seq_fit
  import ozk_pkg::*;
#(
    parameter int BRANCHES = MACRO_BRANCHES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_gram_start,
    input logic i_start,
    input solve_mode_e i_mode,
    input cap_mem_e i_rhs_mem,
    input logic i_abort,
    input logic [3:0] i_log2_n,
    input logic [CHAIN_W-1:0] i_chain,
    input solver_cfg_t i_solver_cfg,
    input branch_cfg_t [BRANCHES-1:0] i_branch_cfg,
    input coeff_map_t [COEFFS-1:0] i_coeff_map,
    /* verilator lint_off UNUSEDSIGNAL */
    // live bank, shadow bank and shadow window only
    input bank_status_t i_bank_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_busy,
    output logic o_writing,
    output logic o_done,
    output logic o_fail,
    output err_e o_err,
    output phase_e o_phase,
    output logic o_lut_sat,
    output logic [CORR_SAT_COUNT_W-1:0] o_corr_sat_count,

    output cap_req_t o_cap_req,
    input  cap_rsp_t i_cap_rsp,

    output lut_write_t o_lut_wr,
    output logic [CHAIN_W-1:0] o_lut_chain,
    output logic o_theta_req,
    output logic o_theta_we,
    output logic [CHAIN_W-1:0] o_theta_chain,
    output logic o_theta_bank,
    output logic [COEFF_W-1:0] o_theta_coeff,
    output cfp32_t o_theta_wdata,
    input logic i_theta_gnt,
    input logic i_theta_rvalid,
    input cfp32_t i_theta_rdata
);

  localparam int SAT_W = 16;

  typedef enum logic [2:0] {
    F_IDLE  = 3'd0,
    F_GRAM  = 3'd1,
    F_READY = 3'd2,
    F_CORR  = 3'd3,
    F_SOLVE = 3'd4,
    F_OPEN  = 3'd5,
    F_LUT   = 3'd6
  } fit_state_e;

  fit_state_e state_r, state_nxt;
  logic pending_r, pending_nxt;
  logic abort_r, abort_nxt;
  solve_mode_e mode_r;
  cap_mem_e rhs_mem_r;
  logic done_r, done_nxt;
  logic fail_r, fail_nxt;
  err_e err_r, err_nxt;

  logic corr_start;
  logic corr_gram;
  logic corr_rhs;
  logic corr_busy;
  logic corr_done;
  logic solve_start;
  logic solve_busy;
  logic solve_done;
  logic solve_fail;
  err_e solve_err;
  logic lut_start;
  logic lut_busy;
  logic lut_done;
  logic [SAT_W-1:0] lut_sat_count;

  logic shadow_bank;
  logic live_bank;

  assign shadow_bank = i_bank_status.shadow;
  assign live_bank   = i_bank_status.live == SEL_BANK1;

  // pass, solve and build sequence
  always_comb begin
    state_nxt = state_r;
    pending_nxt = pending_r;
    abort_nxt = abort_r;
    done_nxt = 1'b0;
    fail_nxt = 1'b0;
    err_nxt = err_r;
    corr_start = 1'b0;
    corr_gram = 1'b0;
    corr_rhs = 1'b0;
    solve_start = 1'b0;
    lut_start = 1'b0;

    if (i_abort && state_r != F_IDLE) abort_nxt = 1'b1;

    case (state_r)
      F_IDLE: begin
        abort_nxt   = 1'b0;
        pending_nxt = 1'b0;
        if (i_gram_start && !i_abort && !corr_busy) begin
          corr_start = 1'b1;
          corr_gram  = 1'b1;
          state_nxt  = F_GRAM;
        end else if (i_start && !i_abort && !corr_busy) begin
          corr_start = 1'b1;
          corr_gram  = 1'b1;
          corr_rhs   = 1'b1;
          state_nxt  = F_CORR;
        end
      end

      F_GRAM: begin
        if (i_start) pending_nxt = 1'b1;
        if (corr_done || (abort_r && !corr_busy)) begin
          state_nxt = abort_nxt ? F_IDLE : F_READY;
        end
      end

      F_READY: begin
        if (abort_nxt) begin
          state_nxt = F_IDLE;
        end else if ((i_start || pending_r) && !corr_busy) begin
          corr_start = 1'b1;
          corr_rhs = 1'b1;
          pending_nxt = 1'b0;
          state_nxt = F_CORR;
        end
      end

      F_CORR: begin
        if (corr_done || (abort_r && !corr_busy)) begin
          if (abort_nxt) begin
            state_nxt = F_IDLE;
          end else begin
            solve_start = 1'b1;
            state_nxt   = F_SOLVE;
          end
        end
      end

      F_SOLVE: begin
        if (solve_fail) begin
          fail_nxt  = !abort_nxt;
          err_nxt   = solve_err;
          state_nxt = F_IDLE;
        end else if (solve_done) begin
          state_nxt = abort_nxt ? F_IDLE : F_OPEN;
        end
      end

      F_OPEN: begin
        if (abort_nxt) begin
          state_nxt = F_IDLE;
        end else if (i_bank_status.shadow_open && !lut_busy) begin
          lut_start = 1'b1;
          state_nxt = F_LUT;
        end
      end

      F_LUT: begin
        if (lut_done) begin
          done_nxt  = !abort_nxt;
          state_nxt = F_IDLE;
        end
      end

      default: state_nxt = F_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= F_IDLE;
      pending_r <= 1'b0;
      abort_r <= 1'b0;
      done_r <= 1'b0;
      fail_r <= 1'b0;
      err_r <= ERR_NONE;
      mode_r <= SOLVE_IDENTIFY;
      rhs_mem_r <= CAP_MEM_PLAY0;
    end else begin
      state_r <= state_nxt;
      pending_r <= pending_nxt;
      abort_r <= abort_nxt;
      done_r <= done_nxt;
      fail_r <= fail_nxt;
      err_r <= err_nxt;
      if (i_start) begin
        mode_r <= i_mode;
        rhs_mem_r <= i_rhs_mem;
      end
    end
  end

  assign o_busy = state_r != F_IDLE && state_r != F_READY;
  assign o_writing = state_r == F_SOLVE || state_r == F_OPEN || state_r == F_LUT || lut_busy;
  assign o_done = done_r;
  assign o_fail = fail_r;
  assign o_err = err_r;

  // the phase of a failure is held with its code
  phase_e phase_r, phase_nxt;

  always_comb begin
    case (state_r)
      F_SOLVE: phase_nxt = PHASE_SOLVE;
      F_OPEN, F_LUT: phase_nxt = PHASE_LUT;
      default: phase_nxt = PHASE_FIT;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) phase_r <= PHASE_FIT;
    else phase_r <= phase_nxt;
  end

  assign o_phase = fail_r ? phase_r : phase_nxt;

  // branch configuration of the correlator
  branch_cfg_t [MAX_BRANCHES-1:0] corr_branch_cfg;

  always_comb begin
    corr_branch_cfg = '0;
    for (int k = 0; k < BRANCHES; k++) begin
      corr_branch_cfg[k] = i_branch_cfg[k];
    end
  end

  // correlator
  logic corr_gram_we;
  logic [GRAM_ADDR_W-1:0] corr_gram_addr;
  cfp32_t corr_gram_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // the pass index is status only
  logic [CORR_PASS_W-1:0] corr_pass_index;
  /* verilator lint_on UNUSEDSIGNAL */
  cap_mem_e corr_rhs_mem;
  col_shift_t [COEFFS-1:0] col_shift;

  assign corr_rhs_mem = i_start ? i_rhs_mem : rhs_mem_r;

  ozk_correlator u_correlator (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (corr_start),
      .i_abort     (i_abort || abort_r),
      .i_gram      (corr_gram),
      .i_rhs       (corr_rhs),
      .i_rhs_mem   (corr_rhs_mem),
      .i_log2_n    (i_log2_n),
      .i_branch_cfg(corr_branch_cfg),
      .i_coeff_map (i_coeff_map),
      .o_busy      (corr_busy),
      .o_done      (corr_done),
      .o_pass_index(corr_pass_index),
      .o_sat_count (o_corr_sat_count),
      .o_col_shift (col_shift),
      .o_cap_req   (o_cap_req),
      .i_cap_rsp   (i_cap_rsp),
      .o_gram_we   (corr_gram_we),
      .o_gram_addr (corr_gram_addr),
      .o_gram_wdata(corr_gram_wdata)
  );

  // solver
  logic solver_rd_req;
  logic [COEFF_W-1:0] solver_rd_index;
  logic solver_rd_gnt;
  logic solver_rd_valid;
  logic solver_wr_valid;
  logic [COEFF_W-1:0] solver_wr_index;
  cfp32_t solver_wr_data;
  logic solver_wr_gnt;
  /* verilator lint_off UNUSEDSIGNAL */
  // the Gram store read port and the solve figures are not mapped to registers
  logic gram_rd_valid;
  cfp32_t gram_rd_data;
  fp32_t cond_estimate;
  fp32_t theta_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  ozk_solver u_solver (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (solve_start),
      .i_mode          (mode_r),
      .i_cfg           (i_solver_cfg),
      .i_col_shift     (col_shift),
      .o_busy          (solve_busy),
      .o_done          (solve_done),
      .o_fail          (solve_fail),
      .o_err           (solve_err),
      .o_cond_estimate (cond_estimate),
      .o_theta_norm    (theta_norm),
      .i_gram_we       (corr_gram_we),
      .i_gram_rd       (1'b0),
      .i_gram_addr     (corr_gram_addr),
      .i_gram_wdata    (corr_gram_wdata),
      .o_gram_rd_valid (gram_rd_valid),
      .o_gram_rd_data  (gram_rd_data),
      .o_theta_rd_req  (solver_rd_req),
      .o_theta_rd_index(solver_rd_index),
      .i_theta_rd_gnt  (solver_rd_gnt),
      .i_theta_rd_valid(solver_rd_valid),
      .i_theta_rd_data (i_theta_rdata),
      .o_theta_wr_valid(solver_wr_valid),
      .o_theta_wr_index(solver_wr_index),
      .o_theta_wr_data (solver_wr_data),
      .i_theta_wr_gnt  (solver_wr_gnt)
  );

  // LUT generator
  logic lut_rd_req;
  logic [COEFF_W-1:0] lut_rd_index;
  logic lut_rd_gnt;
  logic lut_rd_valid;

  ozk_lut_gen #(
      .BRANCHES(BRANCHES)
  ) u_lut_gen (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (lut_start),
      .i_bank          (shadow_bank),
      .i_coeff_map     (i_coeff_map),
      .o_busy          (lut_busy),
      .o_done          (lut_done),
      .o_sat_count     (lut_sat_count),
      .o_theta_rd_req  (lut_rd_req),
      .o_theta_rd_index(lut_rd_index),
      .i_theta_rd_gnt  (lut_rd_gnt),
      .i_theta_rd_valid(lut_rd_valid),
      .i_theta_rd_data (i_theta_rdata),
      .o_lut_wr        (o_lut_wr)
  );

  assign o_lut_chain = i_chain;

  // theta port
  // The solver and the LUT generator never request in the same clock. A solver
  // write is held back while the shadow window is closed, because the bank
  // manager drops a write that finds it closed.
  logic write_ok;
  logic solver_reads;
  logic reader_solver_r;

  assign write_ok = solver_wr_valid && i_bank_status.shadow_open;
  assign solver_reads = !write_ok && solver_rd_req;

  always_comb begin
    o_theta_req = write_ok || solver_rd_req || lut_rd_req;
    o_theta_we = write_ok;
    o_theta_chain = i_chain;
    o_theta_bank = shadow_bank;
    o_theta_coeff = lut_rd_index;
    o_theta_wdata = solver_wr_data;
    if (write_ok) begin
      o_theta_coeff = solver_wr_index;
    end else if (solver_rd_req) begin
      o_theta_bank  = live_bank;
      o_theta_coeff = solver_rd_index;
    end
  end

  assign solver_wr_gnt = i_theta_gnt && write_ok;
  assign solver_rd_gnt = i_theta_gnt && solver_reads;
  assign lut_rd_gnt = i_theta_gnt && !write_ok && !solver_rd_req && lut_rd_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reader_solver_r <= 1'b0;
    end else if (i_theta_gnt && !write_ok) begin
      reader_solver_r <= solver_rd_req;
    end
  end

  assign solver_rd_valid = i_theta_rvalid && reader_solver_r;
  assign lut_rd_valid = i_theta_rvalid && !reader_solver_r;

  // saturated entries, one count pulse each
  logic [SAT_W-1:0] sat_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_left_r <= '0;
    end else if (lut_done) begin
      sat_left_r <= lut_sat_count;
    end else if (sat_left_r != '0) begin
      sat_left_r <= sat_left_r - 1'b1;
    end
  end

  assign o_lut_sat = sat_left_r != '0;

`ifndef SYNTHESIS
  a_one_theta_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {solver_wr_valid, solver_rd_req, lut_rd_req}
  ));

  a_lut_start_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lut_start |-> i_bank_status.shadow_open && !lut_busy);

  a_solve_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      solve_start |-> !solve_busy && !corr_busy);

  a_lut_writes_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lut_wr.valid |-> i_bank_status.shadow_open);
`endif

endmodule
