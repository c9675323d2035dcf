module ozk_bank_mgr
  import ozk_pkg::*;
#(
    parameter int CHAINS   = MACRO_CHAINS,
    parameter int BRANCHES = MACRO_BRANCHES
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic [CHAINS-1:0] o_arm,
    output sel_e [CHAINS-1:0] o_arm_sel,
    output logic [CHAINS-1:0] o_arm_now,
    output logic [CHAINS-1:0] o_withdraw,
    input logic [CHAINS-1:0] i_ack,
    input sel_e [CHAINS-1:0] i_live_sel,
    input logic [CHAINS-1:0] i_armed,
    input logic [CHAINS-1:0] i_drain,
    output lut_write_t [CHAINS-1:0] o_lut_wr,

    input lut_write_t i_apb_lut_wr,
    input logic [CHAIN_W-1:0] i_apb_lut_chain,
    input logic i_apb_theta_req,
    input logic i_apb_theta_we,
    input logic [CHAIN_W-1:0] i_apb_theta_chain,
    input logic i_apb_theta_bank,
    input logic [COEFF_W-1:0] i_apb_theta_coeff,
    input logic i_apb_theta_imag,
    input fp32_t i_apb_theta_wdata,
    output fp32_t o_apb_theta_rdata,
    input logic i_enable_wr,
    input logic [CHAIN_W-1:0] i_enable_chain,
    input logic i_enable_value,
    input logic i_discard,
    input logic i_config_clear,
    input logic [CHAIN_W-1:0] i_config_chain,
    output bank_status_t [CHAINS-1:0] o_status,
    output log_entry_t o_log,

    input logic i_job_busy,
    input logic [CHAIN_W-1:0] i_job_chain,
    input logic i_job_bypass,
    input bank_op_e i_job_op,
    input logic [CHAIN_W-1:0] i_job_op_chain,
    output logic o_job_op_done,
    output logic o_job_op_ok,
    output logic o_job_op_bank,
    input lut_write_t i_job_lut_wr,
    input logic [CHAIN_W-1:0] i_job_lut_chain,
    input logic i_job_theta_req,
    input logic i_job_theta_we,
    input logic [CHAIN_W-1:0] i_job_theta_chain,
    input logic i_job_theta_bank,
    input logic [COEFF_W-1:0] i_job_theta_coeff,
    input cfp32_t i_job_theta_wdata,
    output logic o_job_theta_gnt,
    output logic o_job_theta_rvalid,
    output cfp32_t o_job_theta_rdata
);

  localparam int BANKS = 2;
  localparam int THETA_DEPTH = CHAINS * BANKS * COEFFS;
  localparam int THETA_ADDR_W = $clog2(THETA_DEPTH);
  localparam int FP32_W = 32;

  function automatic sel_e bank_sel(logic bank);
    return bank ? SEL_BANK1 : SEL_BANK0;
  endfunction

  // per-chain state
  sel_e [CHAINS-1:0] live_r, live_nxt;
  logic [CHAINS-1:0] recent_r, recent_nxt;
  bank_state_e [CHAINS-1:0][BANKS-1:0] state_r, state_nxt;
  owner_e [CHAINS-1:0][BANKS-1:0] owner_r, owner_nxt;
  logic [CHAINS-1:0][BANKS-1:0] theta_valid_r, theta_valid_nxt;
  trial_e [CHAINS-1:0] trial_r, trial_nxt;
  logic [CHAINS-1:0] change_r, change_nxt;
  sel_e [CHAINS-1:0] change_sel_r, change_sel_nxt;
  logic [CHAINS-1:0] hold_valid_r, hold_valid_nxt;
  logic [CHAINS-1:0] hold_enable_r, hold_enable_nxt;
  logic [CHAINS-1:0] arm_wait_r, arm_wait_nxt;
  sel_e [CHAINS-1:0] arm_sel_r, arm_sel_nxt;
  logic [CHAINS-1:0] stop_r, stop_nxt;

  logic [CHAINS-1:0] lut_wr_valid_r;
  lut_write_t [CHAINS-1:0] lut_wr_nxt, lut_wr_r;

  logic op_done_r;
  logic op_ok_r, op_ok_nxt;
  logic op_bank_r, op_bank_nxt;
  log_entry_t log_r, log_nxt;

  // derived per-chain conditions
  logic [CHAINS-1:0] shadow;
  sel_e [CHAINS-1:0] cand_sel;
  sel_e [CHAINS-1:0] goal;
  logic [CHAINS-1:0] settled;
  logic [CHAINS-1:0] job_owns;
  logic [CHAINS-1:0] shadow_open;
  logic [CHAINS-1:0] hold_cond;
  logic [CHAINS-1:0] recent_committed;
  logic [CHAINS-1:0] job_lut_legal;
  logic [CHAINS-1:0] job_theta_legal;
  logic [CHAINS-1:0] apb_store;

  for (genvar c = 0; c < CHAINS; c++) begin : g_cond
    assign shadow[c] = !recent_r[c];
    assign cand_sel[c] = bank_sel(shadow[c]);
    assign job_owns[c] = i_job_busy && i_job_chain == CHAIN_W'(c);
    assign settled[c] = !arm_wait_r[c] && !i_armed[c];
    assign recent_committed[c] = state_r[c][recent_r[c]] == BANK_COMMITTED;
    assign shadow_open[c] = trial_r[c] == TRIAL_IDLE && !change_r[c] && settled[c] &&
        i_live_sel[c] == goal[c] && !i_drain[c];
    assign hold_cond[c] = job_owns[c] || trial_r[c] != TRIAL_IDLE || change_r[c];

    always_comb begin
      case (trial_r[c])
        TRIAL_ARMED, TRIAL_RUNNING: goal[c] = cand_sel[c];
        TRIAL_ROLLING: goal[c] = live_r[c];
        default: begin
          if (change_r[c]) begin
            goal[c] = change_sel_r[c];
          end else if (job_owns[c] && i_job_bypass) begin
            goal[c] = SEL_BYPASS;
          end else begin
            goal[c] = live_r[c];
          end
        end
      endcase
    end

    assign job_lut_legal[c] = i_job_lut_wr.valid && i_job_lut_chain == CHAIN_W'(c) &&
        owner_r[c][shadow[c]] == OWNER_JOB && shadow_open[c];
    assign job_theta_legal[c] = o_job_theta_gnt && i_job_theta_we &&
        i_job_theta_chain == CHAIN_W'(c) && i_job_theta_bank == shadow[c] &&
        owner_r[c][shadow[c]] == OWNER_JOB && shadow_open[c];
    assign apb_store[c] = (i_apb_lut_wr.valid && i_apb_lut_chain == CHAIN_W'(c)) ||
        (i_apb_theta_req && i_apb_theta_we && i_apb_theta_chain == CHAIN_W'(c)) ||
        ((i_discard || i_config_clear) && i_config_chain == CHAIN_W'(c));
  end

  // arming
  // An arm is raised when nothing is pending and the tag differs from the goal,
  // or when a pending arm targets a selection that is no longer the goal, which
  // replaces an unflipped trial on BANK_OP_ABORT. While a chain stops after
  // BANK_OP_STOP, a pending change is withdrawn instead and every arm applies
  // in the next clock, so the trial ends without a slot strobe. No arm is
  // raised in the clock a registered LUT write lands.
  for (genvar c = 0; c < CHAINS; c++) begin : g_arm
    always_comb begin
      o_arm[c] = 1'b0;
      o_withdraw[c] = 1'b0;
      if (!arm_wait_r[c] && !lut_wr_valid_r[c]) begin
        if (i_armed[c]) begin
          o_withdraw[c] = stop_r[c];
          o_arm[c] = !stop_r[c] && arm_sel_r[c] != goal[c];
        end else begin
          o_arm[c] = i_live_sel[c] != goal[c];
        end
      end
      o_arm_sel[c] = goal[c];
      o_arm_now[c] = stop_r[c];
    end

    always_comb begin
      arm_wait_nxt[c] = arm_wait_r[c];
      arm_sel_nxt[c]  = arm_sel_r[c];
      if (o_arm[c]) begin
        arm_wait_nxt[c] = 1'b1;
        arm_sel_nxt[c]  = goal[c];
      end else if (i_armed[c] || i_ack[c] || i_live_sel[c] == arm_sel_r[c]) begin
        arm_wait_nxt[c] = 1'b0;
      end
    end
  end

  // state updates
  logic hold_slot_taken;

  always_comb begin
    live_nxt = live_r;
    recent_nxt = recent_r;
    state_nxt = state_r;
    owner_nxt = owner_r;
    theta_valid_nxt = theta_valid_r;
    trial_nxt = trial_r;
    stop_nxt = stop_r;
    change_nxt = change_r;
    change_sel_nxt = change_sel_r;
    hold_valid_nxt = hold_valid_r;
    hold_enable_nxt = hold_enable_r;
    op_ok_nxt = 1'b0;
    op_bank_nxt = 1'b0;
    log_nxt = '0;
    hold_slot_taken = 1'b0;

    for (int c = 0; c < CHAINS; c++) begin
      logic sh;
      logic op_here;
      logic enable_here;
      logic apply;
      logic apply_value;
      logic from_hold;
      logic config_here;

      sh = shadow[c];
      op_here = i_job_op != BANK_OP_NONE && i_job_op_chain == CHAIN_W'(c);

      // changes completing
      if (settled[c]) begin
        if (trial_r[c] == TRIAL_ARMED && i_live_sel[c] == cand_sel[c]) begin
          trial_nxt[c] = TRIAL_RUNNING;
        end
        if (trial_r[c] == TRIAL_ROLLING && i_live_sel[c] == live_r[c]) begin
          trial_nxt[c] = TRIAL_IDLE;
        end
        if (change_r[c] && i_live_sel[c] == change_sel_r[c]) begin
          change_nxt[c] = 1'b0;
          live_nxt[c]   = change_sel_r[c];
        end
      end

      // job requests
      if (op_here) begin
        op_bank_nxt = sh;
        case (i_job_op)
          BANK_OP_CLAIM: begin
            if (trial_r[c] == TRIAL_IDLE && owner_r[c][sh] != OWNER_APB && !apb_store[c]) begin
              owner_nxt[c][sh] = OWNER_JOB;
              op_ok_nxt = 1'b1;
            end
          end
          BANK_OP_ADOPT: begin
            if (trial_r[c] == TRIAL_IDLE && owner_r[c][sh] == OWNER_APB &&
                state_r[c][sh] == BANK_LOADED && !apb_store[c]) begin
              owner_nxt[c][sh] = OWNER_JOB;
              op_ok_nxt = 1'b1;
            end
          end
          BANK_OP_BUILT: begin
            if (owner_r[c][sh] == OWNER_JOB) begin
              theta_valid_nxt[c][sh] = 1'b1;
              op_ok_nxt = 1'b1;
            end
          end
          BANK_OP_TRIAL: begin
            if (trial_r[c] == TRIAL_IDLE && shadow_open[c] && state_r[c][sh] == BANK_LOADED &&
                owner_r[c][sh] == OWNER_JOB) begin
              trial_nxt[c] = TRIAL_ARMED;
              op_ok_nxt = 1'b1;
            end
          end
          BANK_OP_COMMIT: begin
            if (trial_r[c] == TRIAL_RUNNING) begin
              state_nxt[c][sh] = BANK_COMMITTED;
              owner_nxt[c][sh] = OWNER_NONE;
              recent_nxt[c] = sh;
              live_nxt[c] = cand_sel[c];
              trial_nxt[c] = TRIAL_IDLE;
              op_ok_nxt = 1'b1;
            end
          end
          BANK_OP_ROLLBACK: begin
            if (trial_r[c] == TRIAL_RUNNING) begin
              trial_nxt[c] = TRIAL_ROLLING;
              log_nxt = '{
                  valid: 1'b1,
                  code: ERR_NOT_BETTER,
                  chain: CHAIN_W'(c),
                  phase: PHASE_DECIDE
              };
              op_ok_nxt = 1'b1;
            end
          end
          BANK_OP_ABORT: begin
            if (trial_r[c] == TRIAL_ARMED || trial_r[c] == TRIAL_RUNNING) begin
              trial_nxt[c] = TRIAL_ROLLING;
            end
            op_ok_nxt = 1'b1;
          end
          BANK_OP_STOP: begin
            if (trial_nxt[c] != TRIAL_IDLE) begin
              trial_nxt[c] = TRIAL_ROLLING;
              stop_nxt[c]  = 1'b1;
            end
            op_ok_nxt = 1'b1;
          end
          BANK_OP_RELEASE: begin
            if (trial_r[c] == TRIAL_IDLE) begin
              for (int b = 0; b < BANKS; b++) begin
                if (owner_r[c][b] == OWNER_JOB) begin
                  owner_nxt[c][b] = OWNER_NONE;
                end
              end
              op_ok_nxt = 1'b1;
            end
          end
          default: ;
        endcase
      end

      if (trial_nxt[c] == TRIAL_IDLE) stop_nxt[c] = 1'b0;

      // shadow writes
      if (job_lut_legal[c] || job_theta_legal[c]) begin
        state_nxt[c][sh] = BANK_LOADED;
        theta_valid_nxt[c][sh] = 1'b0;
      end
      if ((i_apb_lut_wr.valid && i_apb_lut_chain == CHAIN_W'(c)) ||
          (i_apb_theta_req && i_apb_theta_we && i_apb_theta_chain == CHAIN_W'(c))) begin
        state_nxt[c][sh] = BANK_LOADED;
        owner_nxt[c][sh] = OWNER_APB;
        theta_valid_nxt[c][sh] = 1'b0;
      end
      if (i_discard && i_config_chain == CHAIN_W'(c)) begin
        state_nxt[c][sh] = BANK_EMPTY;
        owner_nxt[c][sh] = OWNER_NONE;
        theta_valid_nxt[c][sh] = 1'b0;
      end
      if (i_config_clear && i_config_chain == CHAIN_W'(c)) begin
        for (int b = 0; b < BANKS; b++) begin
          state_nxt[c][b] = BANK_EMPTY;
          owner_nxt[c][b] = OWNER_NONE;
          theta_valid_nxt[c][b] = 1'b0;
        end
      end

      // enable and disable
      // A held request is applied by one chain per clock and never beside a
      // rollback entry, so a refusal always finds the log port free.
      enable_here = i_enable_wr && i_enable_chain == CHAIN_W'(c);
      // a held enable waits out a configuration write, because that write empties both banks in
      // this clock
      config_here = i_config_clear && i_config_chain == CHAIN_W'(c);
      apply = 1'b0;
      apply_value = 1'b0;
      from_hold = 1'b0;
      if (enable_here) begin
        if (hold_cond[c]) begin
          hold_valid_nxt[c]  = 1'b1;
          hold_enable_nxt[c] = i_enable_value;
        end else begin
          apply = 1'b1;
          apply_value = i_enable_value;
          hold_valid_nxt[c] = 1'b0;
        end
      end else if (hold_valid_r[c] && !hold_cond[c] && !log_nxt.valid && !hold_slot_taken &&
                   !config_here) begin
        apply = 1'b1;
        apply_value = hold_enable_r[c];
        from_hold = 1'b1;
        hold_valid_nxt[c] = 1'b0;
        hold_slot_taken = 1'b1;
      end

      if (apply) begin
        if (apply_value) begin
          if (!recent_committed[c]) begin
            if (from_hold) begin
              log_nxt = '{
                  valid: 1'b1,
                  code: ERR_NO_COMMITTED,
                  chain: CHAIN_W'(c),
                  phase: PHASE_IDLE
              };
            end
          end else if (live_r[c] != bank_sel(recent_r[c])) begin
            change_nxt[c] = 1'b1;
            change_sel_nxt[c] = bank_sel(recent_r[c]);
          end
        end else if (live_r[c] != SEL_BYPASS) begin
          change_nxt[c] = 1'b1;
          change_sel_nxt[c] = SEL_BYPASS;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= {CHAINS{SEL_BYPASS}};
      recent_r <= '1;
      state_r <= {CHAINS * BANKS{BANK_EMPTY}};
      owner_r <= {CHAINS * BANKS{OWNER_NONE}};
      theta_valid_r <= '0;
      trial_r <= {CHAINS{TRIAL_IDLE}};
      stop_r <= '0;
      change_r <= '0;
      change_sel_r <= {CHAINS{SEL_BYPASS}};
      hold_valid_r <= '0;
      hold_enable_r <= '0;
      arm_wait_r <= '0;
      arm_sel_r <= {CHAINS{SEL_BYPASS}};
      op_done_r <= 1'b0;
      op_ok_r <= 1'b0;
      op_bank_r <= 1'b0;
      log_r <= '0;
    end else begin
      live_r <= live_nxt;
      recent_r <= recent_nxt;
      state_r <= state_nxt;
      owner_r <= owner_nxt;
      theta_valid_r <= theta_valid_nxt;
      trial_r <= trial_nxt;
      stop_r <= stop_nxt;
      change_r <= change_nxt;
      change_sel_r <= change_sel_nxt;
      hold_valid_r <= hold_valid_nxt;
      hold_enable_r <= hold_enable_nxt;
      arm_wait_r <= arm_wait_nxt;
      arm_sel_r <= arm_sel_nxt;
      op_done_r <= i_job_op != BANK_OP_NONE;
      op_ok_r <= op_ok_nxt;
      op_bank_r <= op_bank_nxt;
      log_r <= log_nxt;
    end
  end

  assign o_job_op_done = op_done_r;
  assign o_job_op_ok = op_ok_r;
  assign o_job_op_bank = op_bank_r;
  assign o_log = log_r;

  // shadow LUT routing
  // The write is registered here so that no APB or job port reaches the LUT
  // storage of the actuators in the clock it is accepted.
  for (genvar c = 0; c < CHAINS; c++) begin : g_lut
    always_comb begin
      lut_wr_nxt[c] = '0;
      if (job_lut_legal[c]) begin
        lut_wr_nxt[c] = i_job_lut_wr;
        lut_wr_nxt[c].bank = shadow[c];
      end else if (i_apb_lut_wr.valid && i_apb_lut_chain == CHAIN_W'(c)) begin
        lut_wr_nxt[c] = i_apb_lut_wr;
        lut_wr_nxt[c].bank = shadow[c];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lut_wr_valid_r[c] <= 1'b0;
      end else begin
        lut_wr_valid_r[c] <= lut_wr_nxt[c].valid;
      end
    end

    always_ff @(posedge i_clk) begin
      lut_wr_r[c] <= lut_wr_nxt[c];
    end

    always_comb begin
      o_lut_wr[c] = lut_wr_r[c];
      o_lut_wr[c].valid = lut_wr_valid_r[c];
    end
  end

  // status
  for (genvar c = 0; c < CHAINS; c++) begin : g_status
    always_comb begin
      o_status[c].live = live_r[c];
      o_status[c].state = state_r[c];
      o_status[c].owner = owner_r[c];
      o_status[c].trial = trial_r[c];
      o_status[c].theta_valid = theta_valid_r[c];
      o_status[c].shadow = shadow[c];
      o_status[c].shadow_open = shadow_open[c];
      o_status[c].change_armed = change_r[c] || !settled[c] || i_live_sel[c] != goal[c];
      o_status[c].hold_valid = hold_valid_r[c];
      o_status[c].hold_enable = hold_enable_r[c];
      if (hold_valid_r[c]) begin
        o_status[c].dpd_enabled = hold_enable_r[c];
      end else if (change_r[c]) begin
        o_status[c].dpd_enabled = change_sel_r[c] != SEL_BYPASS;
      end else begin
        o_status[c].dpd_enabled = live_r[c] != SEL_BYPASS;
      end
      o_status[c].config_open = live_r[c] == SEL_BYPASS && i_live_sel[c] == SEL_BYPASS &&
          !job_owns[c] && trial_r[c] == TRIAL_IDLE && !change_r[c] && settled[c] && !i_drain[c];
      o_status[c].enable_refused = !hold_cond[c] && !recent_committed[c];
      if (owner_r[c][shadow[c]] == OWNER_JOB) begin
        o_status[c].store_err = ERR_OWNED_STORE;
      end else if (!shadow_open[c]) begin
        o_status[c].store_err = ERR_REFUSED_WRITE;
      end else begin
        o_status[c].store_err = ERR_NONE;
      end
    end
  end

  // theta store
  // Real and imaginary parts sit in separate RAMs, so a 32-bit APB write needs
  // no read-modify-write. APB takes the port first, at most every other clock.
  logic [THETA_ADDR_W-1:0] theta_addr;
  logic theta_en_real;
  logic theta_en_imag;
  logic theta_we;
  fp32_t theta_wdata_real;
  fp32_t theta_wdata_imag;
  fp32_t theta_rdata_real;
  fp32_t theta_rdata_imag;
  logic apb_imag_r;
  logic read_empty_r;
  logic job_rvalid_r;
  logic read_empty;

  function automatic logic [THETA_ADDR_W-1:0] theta_index(logic [CHAIN_W-1:0] chain, logic bank,
                                                          logic [COEFF_W-1:0] coeff);
    return THETA_ADDR_W'((int'(chain) * BANKS + int'(bank)) * COEFFS + int'(coeff));
  endfunction

  function automatic logic bank_empty(logic [CHAIN_W-1:0] chain, logic bank);
    logic empty;
    empty = 1'b1;
    for (int c = 0; c < CHAINS; c++) begin
      if (chain == CHAIN_W'(c)) empty = state_r[c][bank] == BANK_EMPTY;
    end
    return empty;
  endfunction

  assign o_job_theta_gnt = i_job_theta_req && !i_apb_theta_req;

  always_comb begin
    theta_addr = theta_index(i_job_theta_chain, i_job_theta_bank, i_job_theta_coeff);
    theta_en_real = o_job_theta_gnt && (!i_job_theta_we || |job_theta_legal);
    theta_en_imag = theta_en_real;
    theta_we = i_job_theta_we;
    theta_wdata_real = i_job_theta_wdata.re;
    theta_wdata_imag = i_job_theta_wdata.im;
    read_empty = bank_empty(i_job_theta_chain, i_job_theta_bank);
    if (i_apb_theta_req) begin
      theta_addr = theta_index(i_apb_theta_chain, i_apb_theta_bank, i_apb_theta_coeff);
      theta_en_real = !i_apb_theta_we || !i_apb_theta_imag;
      theta_en_imag = !i_apb_theta_we || i_apb_theta_imag;
      theta_we = i_apb_theta_we;
      theta_wdata_real = i_apb_theta_wdata;
      theta_wdata_imag = i_apb_theta_wdata;
      read_empty = bank_empty(i_apb_theta_chain, i_apb_theta_bank);
    end
  end

  ozk_ram_sp #(
      .DEPTH(THETA_DEPTH),
      .WIDTH(FP32_W)
  ) u_theta_real (
      .i_clk  (i_clk),
      .i_en   (theta_en_real),
      .i_we   (theta_we),
      .i_addr (theta_addr),
      .i_wdata(theta_wdata_real),
      .o_rdata(theta_rdata_real)
  );

  ozk_ram_sp #(
      .DEPTH(THETA_DEPTH),
      .WIDTH(FP32_W)
  ) u_theta_imag (
      .i_clk  (i_clk),
      .i_en   (theta_en_imag),
      .i_we   (theta_we),
      .i_addr (theta_addr),
      .i_wdata(theta_wdata_imag),
      .o_rdata(theta_rdata_imag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_rvalid_r <= 1'b0;
    end else begin
      job_rvalid_r <= o_job_theta_gnt && !i_job_theta_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_apb_theta_req || o_job_theta_gnt) begin
      apb_imag_r   <= i_apb_theta_imag;
      read_empty_r <= read_empty;
    end
  end

  assign o_apb_theta_rdata = read_empty_r ? '0 : (apb_imag_r ? theta_rdata_imag : theta_rdata_real);
  assign o_job_theta_rvalid = job_rvalid_r;
  assign o_job_theta_rdata = read_empty_r ? '0 : {theta_rdata_real, theta_rdata_imag};

`ifndef SYNTHESIS
  for (genvar c = 0; c < CHAINS; c++) begin : g_sva
    logic [1:0] outstanding;
    assign outstanding = {trial_r[c] != TRIAL_IDLE, change_r[c]};

    a_one_change :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(outstanding));

    a_withdraw_on_stop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_withdraw[c] |-> stop_r[c] && i_armed[c] && !o_arm[c] && trial_r[c] == TRIAL_ROLLING);

    a_stop_keeps_banks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_r[c] |=> $stable(
        state_r[c]
    ) && $stable(
        live_r[c]
    ));

    logic [2:0] stop_age_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !stop_r[c]) stop_age_r <= '0;
      else if (stop_age_r != '1) stop_age_r <= stop_age_r + 1'b1;
    end

    a_stop_within_six :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_r[c] |-> stop_age_r <= 3'd4);

    a_stop_ends_rolling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_r[c] |-> trial_r[c] == TRIAL_ROLLING);

    a_candidate_not_replaced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_arm[c] && i_armed[c] |-> trial_r[c] == TRIAL_IDLE || trial_r[c] == TRIAL_ROLLING);

    a_enable_onto_committed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_arm[c] && o_arm_sel[c] != SEL_BYPASS && trial_r[c] != TRIAL_ARMED &&
        trial_r[c] != TRIAL_RUNNING |->
        state_r[c][o_arm_sel[c] == SEL_BANK1] == BANK_COMMITTED);

    a_commit_after_trial :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[c][shadow[c]] != BANK_COMMITTED && state_nxt[c][shadow[c]] == BANK_COMMITTED |->
        trial_r[c] == TRIAL_RUNNING && i_live_sel[c] == cand_sel[c]);

    a_write_not_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_lut_wr[c].valid |-> i_live_sel[c] != bank_sel(
        o_lut_wr[c].bank
    ) && !i_armed[c] && !i_drain[c]);

    a_write_accepted_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lut_wr_nxt[c].valid |-> shadow_open[c] && lut_wr_nxt[c].bank == shadow[c]);

    a_write_lands_in_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_lut_wr[c].valid |-> !o_arm[c] && o_lut_wr[c].bank == shadow[c]);

    a_live_committed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_r[c] != SEL_BYPASS |->
        live_r[c] == bank_sel(
        recent_r[c]
    ) && state_r[c][recent_r[c]] == BANK_COMMITTED);

    a_job_lut_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_job_lut_wr.valid && i_job_lut_chain == CHAIN_W'(c) |-> job_lut_legal[c]);

    a_apb_store_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_apb_lut_wr.valid && i_apb_lut_chain == CHAIN_W'(c)) ||
        (i_apb_theta_req && i_apb_theta_we && i_apb_theta_chain == CHAIN_W'(c)) |->
        owner_r[c][shadow[c]] != OWNER_JOB && shadow_open[c]);

    a_apb_theta_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_apb_theta_req && i_apb_theta_we && i_apb_theta_chain == CHAIN_W'(c) |->
        i_apb_theta_bank == shadow[c]);
  end

  a_job_theta_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_theta_gnt && i_job_theta_we |-> |job_theta_legal);

  a_branch_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_lut_wr.valid |-> int'(i_apb_lut_wr.branch) < BRANCHES);

  a_apb_theta_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_theta_req |=> !i_apb_theta_req);
`endif

endmodule
