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
    output loop_gain_t [CHAINS-1:0] o_loop_jmax,
    output logic [15:0] o_margin,
    output logic [31:0] o_strobe_timeout,
    output logic [31:0] o_timer_interval,
    output logic o_auto_track,
    output logic o_auto_monitor,
    output logic [CHAINS-1:0] o_auto_chains,
    output fp32_t o_nmse_alarm,
    output logic [15:0] o_peak_tolerance,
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
    input logic [REJECT_REASONS-1:0][REJECT_COUNT_W-1:0] i_reject_count,
    input logic [CORR_SAT_COUNT_W-1:0] i_corr_sat_count,
    input logic i_extremes_valid,
    input logic [CHAIN_W-1:0] i_extremes_chain,
    input loop_gain_t i_jmin,
    input loop_gain_t i_jmax,
    input fp32_t [CHAINS-1:0] i_noise_energy,
    input peak_power_t [CHAINS-1:0][1:0] i_bank_peak,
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

    input logic i_slope_busy,
    input logic [CHAINS-1:0][1:0] i_slope_valid,
    output logic o_slope_rd,
    output logic o_slope_wr,
    output logic [CHAIN_W-1:0] o_slope_chain,
    output logic o_slope_bank,
    output logic [NODE_W-1:0] o_slope_node,
    output logic [BIN_SLOPE_W-1:0] o_slope_wdata,
    input logic [BIN_SLOPE_W-1:0] i_slope_rd_data,

    output cap_req_t o_cap_req,
    input  cap_rsp_t i_cap_rsp
);

  localparam int LOG_DEPTH = 16;
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int LOG_PORTS = 3;
  localparam build_e BUILD = BRANCHES == SMALL_BRANCHES ? BUILD_SMALL : BUILD_MACRO;
  localparam bit HAS_SLOPE = BUILD == BUILD_SMALL;
  localparam logic [31:0] BUILD_WORD = {8'd0, 8'(ORX_WIDTH), 8'(BRANCHES), 4'(CHAINS), 4'(BUILD)};

  localparam int JOB_FIELD_CHAIN = 4;
  localparam int JOB_FIELD_USE_REF = 8;
  localparam int JOB_FIELD_SLOT_START = 9;
  localparam int LOG_FIELD_CHAIN = 8;
  localparam int LOG_FIELD_PHASE = 12;
  localparam int LOG_FIELD_VALID = 31;
  localparam int LOG_STATUS_OVERFLOW = 8;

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
  logic in_slope;
  logic [3:0] chain_block;
  logic [CHAIN_W-1:0] block_chain;
  logic block_chain_ok;
  logic [CHAIN_W-1:0] theta_chain;
  logic [CHAIN_W-1:0] lut_chain;
  logic [BRANCH_W-1:0] lut_branch;
  logic [CHAIN_W-1:0] slope_chain;
  logic slope_bank;
  logic theta_ok;
  logic lut_ok;
  logic slope_ok;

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
  assign in_slope = i_paddr[15:11] == WIN_SLOPE_BASE[15:11];
  assign slope_chain = i_paddr[10:9];
  assign slope_bank = i_paddr[8];
  assign slope_ok = HAS_SLOPE && int'(slope_chain) < CHAINS;

  logic [15:0] word_addr;
  assign word_addr = {i_paddr[15:2], 2'b00};

  logic is_id;
  logic is_build;
  logic is_irq_status;
  logic is_job_cmd;
  logic is_job_status;
  logic is_job_clocks;
  logic is_cap_rejects;
  logic is_corr_sat_count;
  logic is_log_status;
  logic is_log_data;
  logic rw_hit;
  logic global_mapped;
  logic global_read_only;

  assign is_id = in_global && word_addr == REG_ID;
  assign is_build = in_global && word_addr == REG_BUILD;
  assign is_irq_status = in_global && word_addr == REG_IRQ_STATUS;
  assign is_job_cmd = in_global && word_addr == REG_JOB_CMD;
  assign is_job_status = in_global && word_addr == REG_JOB_STATUS;
  assign is_job_clocks = in_global && word_addr == REG_JOB_CLOCKS;
  assign is_cap_rejects = in_global && word_addr == REG_CAP_REJECTS;
  assign is_corr_sat_count = in_global && word_addr == REG_CORR_SAT_COUNT;
  assign is_log_status = in_global && word_addr == REG_LOG_STATUS;
  assign is_log_data = in_global && word_addr == REG_LOG_DATA;
  assign global_mapped = is_id || is_build || is_irq_status || is_job_cmd || is_job_status ||
      is_job_clocks || is_cap_rejects || is_corr_sat_count || is_log_status || is_log_data || rw_hit;
  assign global_read_only = is_id || is_build || is_job_status || is_job_clocks || is_cap_rejects ||
      is_corr_sat_count || is_log_data;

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
        .i_slope_valid   (i_slope_valid[c]),
        .i_align_wr      (i_align.valid && i_align.chain == CHAIN_W'(c)),
        .i_align         (i_align.value),
        .i_nmse_wr       (i_nmse.valid && i_nmse.chain == CHAIN_W'(c)),
        .i_nmse_candidate(i_nmse.candidate),
        .i_nmse_error    (i_nmse.error_norm),
        .i_nmse_reference(i_nmse.reference_norm),
        .i_loop_gain_wr  (i_extremes_valid && i_extremes_chain == CHAIN_W'(c)),
        .i_jmin          (i_jmin),
        .i_jmax          (i_jmax),
        .i_noise_energy  (i_noise_energy[c]),
        .i_bank_peak     (i_bank_peak[c]),
        .o_enable_wr     (chain_enable_wr[c]),
        .o_enable_value  (chain_enable_value[c]),
        .o_discard       (chain_discard[c]),
        .o_config_clear  (chain_config_clear[c]),
        .o_peak_limit    (o_peak_limit[c]),
        .o_align         (o_align[c]),
        .o_loop_jmax     (o_loop_jmax[c]),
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
  logic [IRQ_BITS-1:0] irq_status_r;
  job_cmd_t job_cmd_r;
  log_entry_t log_head;
  logic [LOG_COUNT_W-1:0] log_count;
  logic log_overflow;
  logic log_dropped;

  logic [31:0] cmd_word;
  job_e cmd_job;
  logic cmd_job_ok;
  logic rw_value_ok;
  logic [31:0] rw_rdata;
  logic [IRQ_BITS-1:0] irq_enable;
  logic [CHAIN_W-1:0] orx_select;
  cap_mem_e page_mem;
  logic page_bit;

  ozk_regs_global #(
      .CHAINS(CHAINS)
  ) u_global (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_global        (in_global),
      .i_word_addr     (word_addr),
      .i_wdata         (i_pwdata),
      .i_strb          (i_pstrb),
      .i_write         (commit),
      .o_hit           (rw_hit),
      .o_value_ok      (rw_value_ok),
      .o_rdata         (rw_rdata),
      .o_ilc_cfg       (o_ilc_cfg),
      .o_cap_cfg       (o_cap_cfg),
      .o_solver_cfg    (o_solver_cfg),
      .o_margin        (o_margin),
      .o_strobe_timeout(o_strobe_timeout),
      .o_timer_interval(o_timer_interval),
      .o_auto_track    (o_auto_track),
      .o_auto_monitor  (o_auto_monitor),
      .o_auto_chains   (o_auto_chains),
      .o_nmse_alarm    (o_nmse_alarm),
      .o_peak_tolerance(o_peak_tolerance),
      .o_align_fixed   (o_align_fixed),
      .o_search_window (o_search_window),
      .o_orx_select    (orx_select),
      .o_irq_enable    (irq_enable),
      .o_page_mem      (page_mem),
      .o_page_bit      (page_bit)
  );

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

  assign theta_bank = i_paddr[8];
  always_comb begin
    window_chain = lut_chain;
    if (in_theta) window_chain = theta_chain;
    if (in_slope) window_chain = slope_chain;
  end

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
      end else if (rw_hit && !rw_value_ok) begin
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
    end else if (in_slope) begin
      mapped = slope_ok;
      if (i_pstrb != 4'hF) begin
        write_err = ERR_REFUSED_WRITE;
      end else if (window_store_err != ERR_NONE) begin
        write_err = window_store_err;
      end else if (slope_bank != window_shadow) begin
        write_err = ERR_REFUSED_WRITE;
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
  logic slope_valid;
  logic window_data_valid;
  logic [31:0] window_data;
  logic [31:0] prdata_r, prdata_nxt;

  // The slope table sits in a one-port RAM of the bin fitter, so a read
  // while the fitter runs is refused rather than held for up to a whole fit.
  assign refused = i_pwrite ? write_err != ERR_NONE : !mapped || (in_slope && i_slope_busy);
  assign commit  = first_access && ready && i_pwrite && write_err == ERR_NONE;

  ozk_regs_window #(
      .CHAINS        (CHAINS),
      .LUT_RD_LATENCY(LUT_RD_LATENCY)
  ) u_window (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_access       (access),
      .i_write        (i_pwrite),
      .i_refused      (refused),
      .i_theta        (in_theta && theta_ok),
      .i_lut          (in_lut && lut_ok),
      .i_cap          (in_cap),
      .o_first        (first_access),
      .o_ready        (ready),
      .o_theta_read   (start_theta_read),
      .i_theta_rdata  (i_apb_theta_rdata),
      .o_lut_read     (start_lut_read),
      .i_lut_chain    (lut_chain),
      .i_lut_empty    (window_empty),
      .i_lut_rd_data  (i_lut_rd_data),
      .i_slope        (in_slope && slope_ok),
      .o_slope_read   (o_slope_rd),
      .i_slope_valid  (slope_valid),
      .i_slope_rd_data(i_slope_rd_data),
      .i_cap_mem      (page_mem),
      .i_cap_addr     ({page_bit, i_paddr[14:6]}),
      .i_cap_slot     (i_paddr[5:3]),
      .i_cap_part     (i_paddr[2]),
      .i_cap_value    (i_pwdata[SAMPLE_W-1:0]),
      .o_cap_req      (o_cap_req),
      .i_cap_rsp      (i_cap_rsp),
      .o_ref_written  (o_ref_written),
      .o_data_valid   (window_data_valid),
      .o_data         (window_data)
  );

  always_comb begin
    slope_valid = 1'b0;
    for (int c = 0; c < CHAINS; c++) begin
      if (slope_chain == CHAIN_W'(c)) slope_valid = i_slope_valid[c][slope_bank];
    end
  end

  assign o_slope_wr = commit && in_slope;
  assign o_slope_chain = slope_chain;
  assign o_slope_bank = slope_bank;
  assign o_slope_node = i_paddr[7:2];
  assign o_slope_wdata = i_pwdata[BIN_SLOPE_W-1:0];

  // A command reaches the sequencer one clock after its write, so BUSY also
  // covers that clock to keep a poll right behind the write from reading idle
  // or the result of the previous job.
  logic status_busy;
  assign status_busy = i_job_status.busy || (job_cmd_r.valid && job_cmd_r.job != JOB_ABORT);

  // read data of registers, taken in the setup phase
  logic [31:0] reg_rdata;

  always_comb begin
    reg_rdata = '0;
    if (in_global) begin
      if (rw_hit) reg_rdata = rw_rdata;
      if (is_id) reg_rdata = ID_VALUE;
      if (is_build) reg_rdata = BUILD_WORD;
      if (is_irq_status) reg_rdata = 32'(irq_status_r);
      if (is_job_status) begin
        reg_rdata = {
          4'd0,
          i_job_status.iteration,
          3'd0,
          status_busy ? ERR_NONE : i_job_status.result,
          i_job_status.phase,
          2'd0,
          i_job_status.chain,
          1'b0,
          i_job_status.job,
          3'd0,
          status_busy
        };
      end
      if (is_job_clocks) reg_rdata = i_job_status.clocks;
      if (is_cap_rejects) reg_rdata = 32'(i_reject_count);
      if (is_corr_sat_count) reg_rdata = 32'(i_corr_sat_count);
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
      irq_status_r <= '0;
      job_cmd_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_events;
      job_cmd_r.valid <= commit && is_job_cmd;
      job_cmd_r.job <= cmd_job;
      job_cmd_r.chain <= cmd_word[JOB_FIELD_CHAIN+:CHAIN_W];
      job_cmd_r.use_ref <= cmd_word[JOB_FIELD_USE_REF];
      job_cmd_r.slot_start <= cmd_word[JOB_FIELD_SLOT_START];
    end
  end

  assign o_irq = |(irq_status_r & irq_enable);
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
      if (in_slope) refusal_log.chain = slope_chain;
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

  assign o_orx_sel = i_orx_steer.valid ? i_orx_steer.chain : orx_select;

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

  a_slope_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slope_rd |-> !i_slope_busy);

  a_one_chain_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(chain_write));
`endif

endmodule
