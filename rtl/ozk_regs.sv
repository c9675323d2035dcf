module ozk_regs
  import ozk_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS,
    parameter int BRANCHES = MACRO_BRANCHES,
    parameter int ORX_WIDTH = MACRO_ORX_WIDTH,
    parameter int LUT_RD_LATENCY = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [15:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [3:0] i_pstrb,
    output logic [31:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,
    output logic o_irq,

    output ilc_cfg_t o_ilc_cfg,
    output cap_cfg_t o_cap_cfg,
    output solver_cfg_t o_solver_cfg,
    output align_t [CHAINS-1:0] o_align,
    output logic [15:0] o_margin,
    output logic [31:0] o_strobe_timeout,
    output logic [31:0] o_timer_interval,
    output logic o_auto_track,
    output logic o_auto_monitor,
    output logic [CHAINS-1:0] o_auto_chains,
    output fp32_t o_nmse_alarm,
    output mag_t [CHAINS-1:0] o_peak_limit,
    output branch_cfg_t [CHAINS-1:0][BRANCHES-1:0] o_branch_cfg,
    output coeff_map_t [CHAINS-1:0][COEFFS-1:0] o_coeff_map,
    output logic [CHAIN_W-1:0] o_orx_sel,

    output job_cmd_t o_job_cmd,
    input job_status_t i_job_status,
    input log_entry_t i_log,
    input logic i_job_done,
    input logic i_job_error,
    input logic i_nmse_alarm,
    input nmse_update_t i_nmse,
    input align_update_t i_align,
    output search_window_t o_search_window,
    output logic o_align_fixed,
    input orx_steer_t i_orx_steer,
    input logic i_ref_locked,
    output logic o_ref_written,

    input sel_e [CHAINS-1:0] i_live_sel,
    input logic [CHAINS-1:0] i_drain,
    input logic [CHAINS-1:0] i_guard_hit,
    input logic [CHAINS-1:0] i_timeout_hit,
    input logic [CHAINS-1:0] i_lut_sat,
    output logic [CHAINS-1:0] o_lut_rd_en,
    output logic [CHAINS-1:0] o_lut_rd_bank,
    output logic [BRANCH_W-1:0] o_lut_rd_branch,
    output logic [NODE_W-1:0] o_lut_rd_node,
    input lut_entry_t [CHAINS-1:0] i_lut_rd_data,

    output lut_write_t o_apb_lut_wr,
    output logic [CHAIN_W-1:0] o_apb_lut_chain,
    output logic o_apb_theta_req,
    output logic o_apb_theta_we,
    output logic [CHAIN_W-1:0] o_apb_theta_chain,
    output logic o_apb_theta_bank,
    output logic [COEFF_W-1:0] o_apb_theta_coeff,
    output logic o_apb_theta_imag,
    output fp32_t o_apb_theta_wdata,
    input fp32_t i_apb_theta_rdata,
    output logic o_enable_wr,
    output logic [CHAIN_W-1:0] o_enable_chain,
    output logic o_enable_value,
    output logic o_discard,
    output logic o_config_clear,
    output logic [CHAIN_W-1:0] o_config_chain,
    input bank_status_t [CHAINS-1:0] i_bank_status,
    input log_entry_t i_bank_log,

    output cap_req_t o_cap_req,
    input  cap_rsp_t i_cap_rsp
);

  localparam int LOG_DEPTH = 16;
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int LOG_PORTS = 3;
  localparam build_e BUILD = BRANCHES == SMALL_BRANCHES ? BUILD_SMALL : BUILD_MACRO;
  localparam logic [31:0] BUILD_WORD = {8'd0, 8'(ORX_WIDTH), 8'(BRANCHES), 4'(CHAINS), 4'(BUILD)};

  // plain read-write registers
  localparam int RW_COUNT = 24;
  localparam int RW_IRQ_ENABLE = 0;
  localparam int RW_ILC_CTRL = 1;
  localparam int RW_ILC_STEP = 2;
  localparam int RW_ILC_RHO = 3;
  localparam int RW_ILC_INIT_GAIN = 4;
  localparam int RW_ILC_AMP_THRESHOLD = 5;
  localparam int RW_ILC_PA_MAX = 6;
  localparam int RW_CAP_CTRL = 7;
  localparam int RW_CAP_SETTLE = 8;
  localparam int RW_CAP_WATCHDOG = 9;
  localparam int RW_CAP_REJECT_LIMIT = 10;
  localparam int RW_CAP_BLANK_THRESHOLD = 11;
  localparam int RW_CAP_SLIP_COHERENCE = 12;
  localparam int RW_CAP_WINDOW_PAGE = 13;
  localparam int RW_SOLVER_LOADING = 14;
  localparam int RW_SOLVER_COND_LIMIT = 15;
  localparam int RW_SOLVER_NORM_LIMIT = 16;
  localparam int RW_TRACK_MU = 17;
  localparam int RW_MARGIN = 18;
  localparam int RW_STROBE_TIMEOUT = 19;
  localparam int RW_TIMER_INTERVAL = 20;
  localparam int RW_AUTO_CTRL = 21;
  localparam int RW_NMSE_ALARM = 22;
  localparam int RW_CAP_SEARCH_WINDOW = 23;

  localparam int ILC_CTRL_ALIGN_FIXED = 6;
  localparam int SEARCH_START_LSB = 0;
  localparam int SEARCH_LAGS_LSB = 16;

  localparam logic [31:0] AUTO_CHAINS_MASK = ((1 << CHAINS) - 1) << 8;

  localparam logic [15:0] RW_OFFSET[RW_COUNT] = '{
      REG_IRQ_ENABLE,
      REG_ILC_CTRL,
      REG_ILC_STEP,
      REG_ILC_RHO,
      REG_ILC_INIT_GAIN,
      REG_ILC_AMP_THRESHOLD,
      REG_ILC_PA_MAX,
      REG_CAP_CTRL,
      REG_CAP_SETTLE,
      REG_CAP_WATCHDOG,
      REG_CAP_REJECT_LIMIT,
      REG_CAP_BLANK_THRESHOLD,
      REG_CAP_SLIP_COHERENCE,
      REG_CAP_WINDOW_PAGE,
      REG_SOLVER_LOADING,
      REG_SOLVER_COND_LIMIT,
      REG_SOLVER_NORM_LIMIT,
      REG_TRACK_MU,
      REG_MARGIN,
      REG_STROBE_TIMEOUT,
      REG_TIMER_INTERVAL,
      REG_AUTO_CTRL,
      REG_NMSE_ALARM,
      REG_CAP_SEARCH_WINDOW
  };

  localparam logic [31:0] RW_MASK[RW_COUNT] = '{
      32'h0000_000F,
      32'h0000_F77F,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_0003,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_0107,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0003 | AUTO_CHAINS_MASK,
      32'hFFFF_FFFF,
      32'h01FF_03FF
  };

  localparam logic [31:0] RW_RESET[RW_COUNT] = '{
      32'h0000_0000,
      32'h0000_D408,
      32'h0000_2000,
      32'h0000_1000,
      32'h0000_2000,
      32'h0000_0400,
      32'h0000_7FFF,
      32'h0000_0000,
      32'h0000_0100,
      32'h0010_0000,
      32'h0000_0010,
      32'h0000_1000,
      32'h0000_4000,
      32'h0000_0000,
      32'h3586_37BD,
      32'h4974_2400,
      32'h4280_0000,
      32'h3F00_0000,
      32'h0000_1425,
      32'h0009_6000,
      32'h00EA_6000,
      AUTO_CHAINS_MASK,
      32'h3C23_D70A,
      32'h0080_0001
  };

  localparam int JOB_FIELD_CHAIN = 4;
  localparam int JOB_FIELD_USE_REF = 8;
  localparam int JOB_FIELD_SLOT_START = 9;
  localparam int LOG_FIELD_CHAIN = 8;
  localparam int LOG_FIELD_PHASE = 12;
  localparam int LOG_FIELD_VALID = 31;
  localparam int LOG_STATUS_OVERFLOW = 8;
  localparam int PAGE_FIELD_PAGE = 8;

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // APB phases
  logic setup;
  logic access;
  assign setup  = i_psel && !i_penable;
  assign access = i_psel && i_penable;

  // address decode
  logic in_global;
  logic in_chain_block;
  logic in_theta;
  logic in_lut;
  logic in_cap;
  logic [3:0] chain_block;
  logic [CHAIN_W-1:0] block_chain;
  logic block_chain_ok;
  logic [CHAIN_W-1:0] theta_chain;
  logic [CHAIN_W-1:0] lut_chain;
  logic [BRANCH_W-1:0] lut_branch;
  logic theta_ok;
  logic lut_ok;

  assign in_global = i_paddr[15:8] == 8'h00;
  assign chain_block = i_paddr[11:8];
  assign block_chain = CHAIN_W'(chain_block - 4'd1);
  assign block_chain_ok = chain_block != 4'd0 && int'(chain_block) <= CHAINS;
  assign in_chain_block = i_paddr[15:12] == 4'h0 && block_chain_ok;
  assign in_theta = i_paddr[15:11] == WIN_THETA_BASE[15:11];
  assign theta_chain = i_paddr[10:9];
  assign theta_ok = int'(theta_chain) < CHAINS;
  assign in_lut = i_paddr[15:14] == WIN_LUT_BASE[15:14];
  assign lut_chain = i_paddr[13:12];
  assign lut_branch = i_paddr[11:8];
  assign lut_ok = int'(lut_chain) < CHAINS && int'(lut_branch) < BRANCHES;
  assign in_cap = i_paddr[15];

  logic [15:0] word_addr;
  assign word_addr = {i_paddr[15:2], 2'b00};

  logic is_id;
  logic is_build;
  logic is_irq_status;
  logic is_job_cmd;
  logic is_job_status;
  logic is_job_clocks;
  logic is_log_status;
  logic is_log_data;
  logic [RW_COUNT-1:0] rw_hit;
  logic global_mapped;
  logic global_read_only;

  always_comb begin
    for (int r = 0; r < RW_COUNT; r++) begin
      rw_hit[r] = in_global && word_addr == RW_OFFSET[r];
    end
  end

  assign is_id = in_global && word_addr == REG_ID;
  assign is_build = in_global && word_addr == REG_BUILD;
  assign is_irq_status = in_global && word_addr == REG_IRQ_STATUS;
  assign is_job_cmd = in_global && word_addr == REG_JOB_CMD;
  assign is_job_status = in_global && word_addr == REG_JOB_STATUS;
  assign is_job_clocks = in_global && word_addr == REG_JOB_CLOCKS;
  assign is_log_status = in_global && word_addr == REG_LOG_STATUS;
  assign is_log_data = in_global && word_addr == REG_LOG_DATA;
  assign global_mapped = is_id || is_build || is_irq_status || is_job_cmd || is_job_status ||
      is_job_clocks || is_log_status || is_log_data || |rw_hit;
  assign global_read_only = is_id || is_build || is_job_status || is_job_clocks || is_log_data;

  // chain register sets
  logic [CHAINS-1:0] chain_mapped;
  err_e [CHAINS-1:0] chain_err;
  logic [CHAINS-1:0][31:0] chain_rdata;
  logic [CHAINS-1:0] chain_write;
  logic [CHAINS-1:0] chain_enable_wr;
  logic [CHAINS-1:0] chain_enable_value;
  logic [CHAINS-1:0] chain_discard;
  logic [CHAINS-1:0] chain_config_clear;
  logic [CHAINS-1:0] job_owns;

  logic mapped;
  err_e write_err;
  logic commit;

  for (genvar c = 0; c < CHAINS; c++) begin : g_chain
    assign job_owns[c] = i_job_status.busy && i_job_status.chain == CHAIN_W'(c);
    assign chain_write[c] = commit && in_chain_block && block_chain == CHAIN_W'(c);

    ozk_regs_chain #(
        .BRANCHES(BRANCHES)
    ) u_chain (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_offset        ({i_paddr[7:2], 2'b00}),
        .i_wdata         (i_pwdata),
        .i_strb          (i_pstrb),
        .i_write         (chain_write[c]),
        .o_mapped        (chain_mapped[c]),
        .o_write_err     (chain_err[c]),
        .o_rdata         (chain_rdata[c]),
        .i_bank_status   (i_bank_status[c]),
        .i_job_owns      (job_owns[c]),
        .i_live_sel      (i_live_sel[c]),
        .i_drain         (i_drain[c]),
        .i_guard_hit     (i_guard_hit[c]),
        .i_timeout_hit   (i_timeout_hit[c]),
        .i_lut_sat       (i_lut_sat[c]),
        .i_align_wr      (i_align.valid && i_align.chain == CHAIN_W'(c)),
        .i_align         (i_align.value),
        .i_nmse_wr       (i_nmse.valid && i_nmse.chain == CHAIN_W'(c)),
        .i_nmse_candidate(i_nmse.candidate),
        .i_nmse_error    (i_nmse.error_norm),
        .i_nmse_reference(i_nmse.reference_norm),
        .o_enable_wr     (chain_enable_wr[c]),
        .o_enable_value  (chain_enable_value[c]),
        .o_discard       (chain_discard[c]),
        .o_config_clear  (chain_config_clear[c]),
        .o_peak_limit    (o_peak_limit[c]),
        .o_align         (o_align[c]),
        .o_branch_cfg    (o_branch_cfg[c]),
        .o_coeff_map     (o_coeff_map[c])
    );
  end

  logic block_mapped;
  err_e block_err;
  logic [31:0] block_rdata;

  always_comb begin
    block_mapped = 1'b0;
    block_err = ERR_NONE;
    block_rdata = '0;
    for (int c = 0; c < CHAINS; c++) begin
      if (block_chain == CHAIN_W'(c)) begin
        block_mapped = chain_mapped[c];
        block_err = chain_err[c];
        block_rdata = chain_rdata[c];
      end
    end
  end

  // global registers
  logic [RW_COUNT-1:0][31:0] rw_r;
  logic [IRQ_BITS-1:0] irq_status_r;
  job_cmd_t job_cmd_r;
  log_entry_t log_head;
  logic [LOG_COUNT_W-1:0] log_count;
  logic log_overflow;
  logic log_dropped;

  logic [31:0] rw_new;
  logic [31:0] cmd_word;
  job_e cmd_job;
  logic cmd_job_ok;
  logic rw_value_ok;

  always_comb begin
    rw_new = '0;
    for (int r = 0; r < RW_COUNT; r++) begin
      if (rw_hit[r]) begin
        rw_new = ((rw_r[r] & ~strobe_mask(i_pstrb)) | (i_pwdata & strobe_mask(i_pstrb))) &
            RW_MASK[r];
      end
    end
  end

  always_comb begin
    rw_value_ok = 1'b1;
    if (rw_hit[RW_ILC_CTRL]) begin
      rw_value_ok = rw_new[3:0] != 4'd0 && int'(rw_new[10:8]) <= MAX_LOG2_L &&
          int'(rw_new[15:12]) >= MIN_LOG2_N && int'(rw_new[15:12]) <= MAX_LOG2_N;
    end
    if (rw_hit[RW_CAP_CTRL]) begin
      rw_value_ok = int'(rw_new[1:0]) < CHAINS;
    end
    if (rw_hit[RW_CAP_WINDOW_PAGE]) begin
      rw_value_ok = rw_new[2:0] <= 3'(CAP_MEM_OBS1);
    end
    if (rw_hit[RW_CAP_SEARCH_WINDOW]) begin
      rw_value_ok = rw_new[SEARCH_LAGS_LSB+:SEARCH_LAGS_W] != '0 &&
          int'(rw_new[SEARCH_LAGS_LSB+:SEARCH_LAGS_W]) <= SEARCH_MAX_LAGS;
    end
  end

  assign cmd_word = i_pwdata & strobe_mask(i_pstrb);
  assign cmd_job  = job_e'(cmd_word[2:0]);

  always_comb begin
    case (cmd_job)
      JOB_REF_CAPTURE, JOB_IDENTIFY, JOB_TRACK, JOB_MONITOR, JOB_VERIFY: begin
        cmd_job_ok = int'(cmd_word[JOB_FIELD_CHAIN+:CHAIN_W]) < CHAINS;
      end
      JOB_ABORT: cmd_job_ok = 1'b1;
      default:   cmd_job_ok = 1'b0;
    endcase
  end

  // window targets
  logic [CHAIN_W-1:0] window_chain;
  logic theta_bank;
  err_e window_store_err;
  logic window_shadow;
  logic window_empty;
  cap_mem_e page_mem;
  logic page_bit;

  assign theta_bank = i_paddr[8];
  assign window_chain = in_theta ? theta_chain : lut_chain;
  assign page_mem = cap_mem_e'(rw_r[RW_CAP_WINDOW_PAGE][2:0]);
  assign page_bit = rw_r[RW_CAP_WINDOW_PAGE][PAGE_FIELD_PAGE];

  always_comb begin
    window_store_err = ERR_REFUSED_WRITE;
    window_shadow = 1'b0;
    window_empty = 1'b1;
    for (int c = 0; c < CHAINS; c++) begin
      if (window_chain == CHAIN_W'(c)) begin
        window_store_err = i_bank_status[c].store_err;
        window_shadow = i_bank_status[c].shadow;
        window_empty = i_bank_status[c].state[i_bank_status[c].shadow] == BANK_EMPTY;
      end
    end
  end

  // write outcome
  always_comb begin
    mapped = 1'b0;
    write_err = ERR_NONE;
    if (in_global) begin
      mapped = global_mapped;
      if (global_read_only) begin
        write_err = ERR_REFUSED_WRITE;
      end else if (|rw_hit && !rw_value_ok) begin
        write_err = ERR_REFUSED_WRITE;
      end else if (is_job_cmd && !cmd_job_ok) begin
        write_err = ERR_REFUSED_WRITE;
      end else if (is_job_cmd && i_job_status.busy && cmd_job != JOB_ABORT) begin
        write_err = ERR_BUSY;
      end
    end else if (in_chain_block) begin
      mapped = block_mapped;
      write_err = block_err;
    end else if (in_theta) begin
      mapped = theta_ok;
      if (i_pstrb != 4'hF) begin
        write_err = ERR_REFUSED_WRITE;
      end else if (window_store_err != ERR_NONE) begin
        write_err = window_store_err;
      end else if (theta_bank != window_shadow) begin
        write_err = ERR_REFUSED_WRITE;
      end
    end else if (in_lut) begin
      mapped = lut_ok;
      if (i_pstrb != 4'hF) begin
        write_err = ERR_REFUSED_WRITE;
      end else begin
        write_err = window_store_err;
      end
    end else if (in_cap) begin
      mapped = 1'b1;
      if (i_pstrb != 4'hF || page_mem != CAP_MEM_REF) begin
        write_err = ERR_REFUSED_WRITE;
      end else if (i_ref_locked) begin
        write_err = ERR_OWNED_STORE;
      end
    end
    if (!mapped) begin
      write_err = ERR_REFUSED_WRITE;
    end
  end

  // windows
  logic first_access;
  logic ready;
  logic refused;
  logic start_theta_read;
  logic start_lut_read;
  logic window_data_valid;
  logic [31:0] window_data;
  logic [31:0] prdata_r, prdata_nxt;

  assign refused = i_pwrite ? write_err != ERR_NONE : !mapped;
  assign commit  = first_access && ready && i_pwrite && write_err == ERR_NONE;

  ozk_regs_window #(
      .CHAINS        (CHAINS),
      .LUT_RD_LATENCY(LUT_RD_LATENCY)
  ) u_window (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_access     (access),
      .i_write      (i_pwrite),
      .i_refused    (refused),
      .i_theta      (in_theta && theta_ok),
      .i_lut        (in_lut && lut_ok),
      .i_cap        (in_cap),
      .o_first      (first_access),
      .o_ready      (ready),
      .o_theta_read (start_theta_read),
      .i_theta_rdata(i_apb_theta_rdata),
      .o_lut_read   (start_lut_read),
      .i_lut_chain  (lut_chain),
      .i_lut_empty  (window_empty),
      .i_lut_rd_data(i_lut_rd_data),
      .i_cap_mem    (page_mem),
      .i_cap_addr   ({page_bit, i_paddr[14:6]}),
      .i_cap_slot   (i_paddr[5:3]),
      .i_cap_part   (i_paddr[2]),
      .i_cap_value  (i_pwdata[SAMPLE_W-1:0]),
      .o_cap_req    (o_cap_req),
      .i_cap_rsp    (i_cap_rsp),
      .o_ref_written(o_ref_written),
      .o_data_valid (window_data_valid),
      .o_data       (window_data)
  );

  // read data of registers, taken in the setup phase
  logic [31:0] reg_rdata;

  always_comb begin
    reg_rdata = '0;
    if (in_global) begin
      for (int r = 0; r < RW_COUNT; r++) begin
        if (rw_hit[r]) reg_rdata = rw_r[r];
      end
      if (is_id) reg_rdata = ID_VALUE;
      if (is_build) reg_rdata = BUILD_WORD;
      if (is_irq_status) reg_rdata = 32'(irq_status_r);
      if (is_job_status) begin
        reg_rdata = {
          4'd0,
          i_job_status.iteration,
          3'd0,
          i_job_status.result,
          i_job_status.phase,
          2'd0,
          i_job_status.chain,
          1'b0,
          i_job_status.job,
          3'd0,
          i_job_status.busy
        };
      end
      if (is_job_clocks) reg_rdata = i_job_status.clocks;
      if (is_log_status) begin
        reg_rdata = 32'(log_count);
        reg_rdata[LOG_STATUS_OVERFLOW] = log_overflow;
      end
      if (is_log_data && log_head.valid) begin
        reg_rdata = 32'(log_head.code);
        reg_rdata[LOG_FIELD_CHAIN+:CHAIN_W] = log_head.chain;
        reg_rdata[LOG_FIELD_PHASE+:4] = log_head.phase;
        reg_rdata[LOG_FIELD_VALID] = 1'b1;
      end
    end else if (in_chain_block) begin
      reg_rdata = block_rdata;
    end
  end

  always_comb begin
    prdata_nxt = prdata_r;
    if (setup) prdata_nxt = reg_rdata;
    if (window_data_valid) prdata_nxt = window_data;
    if (first_access && refused) prdata_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
    end else begin
      prdata_r <= prdata_nxt;
    end
  end

  assign o_pready = i_rst_n && ready;
  assign o_pslverr = i_rst_n && first_access && ready && refused;
  assign o_prdata = prdata_r;

  // window requests
  assign o_apb_theta_req = start_theta_read || (commit && in_theta);
  assign o_apb_theta_we = i_pwrite;
  assign o_apb_theta_chain = theta_chain;
  assign o_apb_theta_bank = theta_bank;
  assign o_apb_theta_coeff = i_paddr[7:3];
  assign o_apb_theta_imag = i_paddr[2];
  assign o_apb_theta_wdata = i_pwdata;

  always_comb begin
    o_apb_lut_wr = '0;
    o_apb_lut_wr.valid = commit && in_lut;
    o_apb_lut_wr.bank = window_shadow;
    o_apb_lut_wr.branch = lut_branch;
    o_apb_lut_wr.node = i_paddr[7:2];
    o_apb_lut_wr.data = i_pwdata;
  end
  assign o_apb_lut_chain = lut_chain;

  for (genvar c = 0; c < CHAINS; c++) begin : g_lut_read
    assign o_lut_rd_en[c]   = start_lut_read && lut_chain == CHAIN_W'(c);
    assign o_lut_rd_bank[c] = i_bank_status[c].shadow;
  end
  assign o_lut_rd_branch = lut_branch;
  assign o_lut_rd_node   = i_paddr[7:2];


  // requests to the bank manager
  always_comb begin
    o_enable_wr = 1'b0;
    o_enable_value = 1'b0;
    o_discard = 1'b0;
    o_config_clear = 1'b0;
    for (int c = 0; c < CHAINS; c++) begin
      o_enable_wr = o_enable_wr || chain_enable_wr[c];
      o_enable_value = o_enable_value || (chain_enable_wr[c] && chain_enable_value[c]);
      o_discard = o_discard || chain_discard[c];
      o_config_clear = o_config_clear || chain_config_clear[c];
    end
  end
  assign o_enable_chain = block_chain;
  assign o_config_chain = block_chain;

  // global register writes
  logic [IRQ_BITS-1:0] irq_events;
  logic [IRQ_BITS-1:0] irq_clear;
  logic log_pop;
  log_entry_t refusal_log;

  always_comb begin
    irq_events = '0;
    irq_events[IRQ_JOB_DONE] = i_job_done;
    irq_events[IRQ_JOB_ERROR] = i_job_error;
    irq_events[IRQ_NMSE_ALARM] = i_nmse_alarm;
    irq_events[IRQ_LOG_OVERFLOW] = log_dropped;
    irq_clear = commit && is_irq_status && i_pstrb[0] ? i_pwdata[IRQ_BITS-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RW_COUNT; r++) begin
        rw_r[r] <= RW_RESET[r];
      end
      irq_status_r <= '0;
      job_cmd_r <= '0;
    end else begin
      for (int r = 0; r < RW_COUNT; r++) begin
        if (commit && rw_hit[r]) rw_r[r] <= rw_new;
      end
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_events;
      job_cmd_r.valid <= commit && is_job_cmd;
      job_cmd_r.job <= cmd_job;
      job_cmd_r.chain <= cmd_word[JOB_FIELD_CHAIN+:CHAIN_W];
      job_cmd_r.use_ref <= cmd_word[JOB_FIELD_USE_REF];
      job_cmd_r.slot_start <= cmd_word[JOB_FIELD_SLOT_START];
    end
  end

  assign o_irq = |(irq_status_r & rw_r[RW_IRQ_ENABLE][IRQ_BITS-1:0]);
  assign o_job_cmd = job_cmd_r;

  // error log
  always_comb begin
    refusal_log = '0;
    refusal_log.valid = first_access && ready && i_pwrite && write_err != ERR_NONE;
    refusal_log.code = write_err;
    refusal_log.phase = i_job_status.busy ? i_job_status.phase : PHASE_IDLE;
    if (mapped) begin
      if (in_chain_block) refusal_log.chain = block_chain;
      if (in_theta || in_lut) refusal_log.chain = window_chain;
    end
  end

  assign log_pop = first_access && ready && is_log_data && !i_pwrite && prdata_r[LOG_FIELD_VALID];

  ozk_err_log #(
      .DEPTH(LOG_DEPTH),
      .PORTS(LOG_PORTS)
  ) u_log (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push          ({i_log, i_bank_log, refusal_log}),
      .i_pop           (log_pop),
      .i_clear_overflow(commit && is_log_status && i_pstrb[1] && i_pwdata[LOG_STATUS_OVERFLOW]),
      .o_head          (log_head),
      .o_count         (log_count),
      .o_overflow      (log_overflow),
      .o_dropped       (log_dropped)
  );

  // configuration outputs
  always_comb begin
    o_ilc_cfg.iterations = rw_r[RW_ILC_CTRL][3:0];
    o_ilc_cfg.gain_law = rw_r[RW_ILC_CTRL][4];
    o_ilc_cfg.auto_step = rw_r[RW_ILC_CTRL][5];
    o_ilc_cfg.log2_l = rw_r[RW_ILC_CTRL][10:8];
    o_ilc_cfg.log2_n = rw_r[RW_ILC_CTRL][15:12];
    o_ilc_cfg.beta = rw_r[RW_ILC_STEP][STEP_W-1:0];
    o_ilc_cfg.rho = rw_r[RW_ILC_RHO][STEP_W-1:0];
    o_ilc_cfg.init_gain = rw_r[RW_ILC_INIT_GAIN][STEP_W-1:0];
    o_ilc_cfg.amp_threshold = rw_r[RW_ILC_AMP_THRESHOLD][MAG_W-1:0];
    o_ilc_cfg.pa_max = rw_r[RW_ILC_PA_MAX][MAG_W-1:0];

    o_cap_cfg.settle = rw_r[RW_CAP_SETTLE][15:0];
    o_cap_cfg.watchdog = rw_r[RW_CAP_WATCHDOG];
    o_cap_cfg.reject_limit = rw_r[RW_CAP_REJECT_LIMIT][7:0];
    o_cap_cfg.blank_threshold = rw_r[RW_CAP_BLANK_THRESHOLD];
    o_cap_cfg.slip_coherence = rw_r[RW_CAP_SLIP_COHERENCE][15:0];

    o_solver_cfg.loading = rw_r[RW_SOLVER_LOADING];
    o_solver_cfg.cond_limit = rw_r[RW_SOLVER_COND_LIMIT];
    o_solver_cfg.norm_limit = rw_r[RW_SOLVER_NORM_LIMIT];
    o_solver_cfg.mu = rw_r[RW_TRACK_MU];
  end

  assign o_margin = rw_r[RW_MARGIN][15:0];
  assign o_strobe_timeout = rw_r[RW_STROBE_TIMEOUT];
  assign o_timer_interval = rw_r[RW_TIMER_INTERVAL];
  assign o_auto_track = rw_r[RW_AUTO_CTRL][0];
  assign o_auto_monitor = rw_r[RW_AUTO_CTRL][1];
  assign o_auto_chains = rw_r[RW_AUTO_CTRL][8+:CHAINS];
  assign o_nmse_alarm = rw_r[RW_NMSE_ALARM];
  assign o_align_fixed = rw_r[RW_ILC_CTRL][ILC_CTRL_ALIGN_FIXED];
  assign o_search_window.start = rw_r[RW_CAP_SEARCH_WINDOW][SEARCH_START_LSB+:ALIGN_DELAY_W];
  assign o_search_window.lags = rw_r[RW_CAP_SEARCH_WINDOW][SEARCH_LAGS_LSB+:SEARCH_LAGS_W];
  assign o_orx_sel = i_orx_steer.valid ? i_orx_steer.chain : rw_r[RW_CAP_CTRL][CHAIN_W-1:0];

`ifndef SYNTHESIS
  a_address_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && !o_pready |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));

  a_refusal_logged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pslverr && i_pwrite |-> refusal_log.valid);

  a_one_chain_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(chain_write));
`endif

endmodule
