module ozk_dpd
  import ozk_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS,
    parameter int BRANCHES = MACRO_BRANCHES,
    parameter int ORX_WIDTH = MACRO_ORX_WIDTH
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [CHAINS-1:0] i_tx_valid,
    input  logic  [CHAINS-1:0] i_tx_slot,
    input  pair_t [CHAINS-1:0] i_tx_pair,
    output logic  [CHAINS-1:0] o_dac_valid,
    output pair_t [CHAINS-1:0] o_dac_pair,

    input logic i_orx_valid,
    input logic [4*ORX_WIDTH-1:0] i_orx_pair,
    input logic [1:0] i_orx_over,
    output logic [1:0] o_orx_sel,

    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [15:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection is ignored
    input logic [2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,
    output logic o_irq
);

  // actuator LUT read port, address to data in clocks
  localparam int ACT_LUT_RD_LATENCY = 1;

  // the Macro build fits with the correlator, solver and LUT generator, the
  // Small-cell build with the bin fitter
  localparam bit HAS_SOLVER = BRANCHES != SMALL_BRANCHES;

  // actuators
  logic [CHAINS-1:0] arm;
  sel_e [CHAINS-1:0] arm_sel;
  logic [CHAINS-1:0] arm_now;
  logic [CHAINS-1:0] withdraw;
  logic [CHAINS-1:0] ack;
  logic [CHAINS-1:0] timeout_hit;
  logic [CHAINS-1:0] armed;
  logic [CHAINS-1:0] drain;
  sel_e [CHAINS-1:0] live_sel;
  branch_cfg_t [CHAINS-1:0][BRANCHES-1:0] branch_cfg;
  mag_t [CHAINS-1:0] peak_limit;
  logic [CHAINS-1:0] guard_hit;
  lut_write_t [CHAINS-1:0] lut_wr;
  logic [CHAINS-1:0] lut_rd_en;
  logic [CHAINS-1:0] lut_rd_bank;
  logic [BRANCH_W-1:0] lut_rd_branch;
  logic [NODE_W-1:0] lut_rd_node;
  lut_entry_t [CHAINS-1:0] lut_rd_data;
  logic [CHAINS-1:0] regs_lut_rd_en;
  logic [CHAINS-1:0] regs_lut_rd_bank;
  logic [BRANCH_W-1:0] regs_lut_rd_branch;
  logic [NODE_W-1:0] regs_lut_rd_node;
  logic [31:0] strobe_timeout;
  tap_stream_t [CHAINS-1:0] tap;
  play_stream_t play;
  logic [CHAINS-1:0] src_play;
  logic [CHAINS-1:0] dac_valid;
  pair_t [CHAINS-1:0] dac_pair;

  for (genvar c = 0; c < CHAINS; c++) begin : g_chain
    ozk_actuator #(
        .BRANCHES(BRANCHES)
    ) u_actuator (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_tx_valid      (i_tx_valid[c]),
        .i_tx_slot       (i_tx_slot[c]),
        .i_tx_pair       (i_tx_pair[c]),
        .i_play          (play),
        .i_src_play      (src_play[c]),
        .i_arm           (arm[c]),
        .i_arm_sel       (arm_sel[c]),
        .i_arm_now       (arm_now[c]),
        .i_withdraw      (withdraw[c]),
        .i_strobe_timeout(strobe_timeout),
        .o_ack           (ack[c]),
        .o_timeout_hit   (timeout_hit[c]),
        .o_armed         (armed[c]),
        .o_drain         (drain[c]),
        .o_live_sel      (live_sel[c]),
        .i_branch_cfg    (branch_cfg[c]),
        .i_peak_limit    (peak_limit[c]),
        .o_guard_hit     (guard_hit[c]),
        .i_lut_wr        (lut_wr[c]),
        .i_lut_rd_en     (lut_rd_en[c]),
        .i_lut_rd_bank   (lut_rd_bank[c]),
        .i_lut_rd_branch (lut_rd_branch),
        .i_lut_rd_node   (lut_rd_node),
        .o_lut_rd_data   (lut_rd_data[c]),
        .o_tap           (tap[c]),
        .o_dac_valid     (dac_valid[c]),
        .o_dac_pair      (dac_pair[c])
    );

    // The output register clears one clock into reset, so the port is gated
    // to be low from the first clock of reset.
    assign o_dac_valid[c] = i_rst_n && dac_valid[c];
    assign o_dac_pair[c]  = i_rst_n ? dac_pair[c] : '0;
  end

  // registers
  ilc_cfg_t ilc_cfg;
  cap_cfg_t cap_cfg;
  solver_cfg_t solver_cfg;
  align_t [CHAINS-1:0] align;
  loop_gain_t [CHAINS-1:0] loop_jmax;
  logic [15:0] margin;
  logic [31:0] timer_interval;
  logic auto_track;
  logic auto_monitor;
  logic [CHAINS-1:0] auto_chains;
  fp32_t nmse_alarm;
  logic [15:0] peak_tolerance;
  coeff_map_t [CHAINS-1:0][COEFFS-1:0] coeff_map;
  job_cmd_t job_cmd;
  logic ref_written;
  cap_req_t cap_apb_req;
  cap_rsp_t cap_apb_rsp;
  logic [CHAIN_W-1:0] orx_request;
  lut_write_t apb_lut_wr;
  logic [CHAIN_W-1:0] apb_lut_chain;
  logic apb_theta_req;
  logic apb_theta_we;
  logic [CHAIN_W-1:0] apb_theta_chain;
  logic apb_theta_bank;
  logic [COEFF_W-1:0] apb_theta_coeff;
  logic apb_theta_imag;
  fp32_t apb_theta_wdata;
  fp32_t apb_theta_rdata;
  logic enable_wr;
  logic [CHAIN_W-1:0] enable_chain;
  logic enable_value;
  logic discard;
  logic config_clear;
  logic [CHAIN_W-1:0] config_chain;
  bank_status_t [CHAINS-1:0] bank_status;
  log_entry_t bank_log;

  job_status_t job_status;
  log_entry_t seq_log;
  logic job_done;
  logic job_error;
  logic nmse_alarm_hit;
  nmse_update_t nmse;
  orx_steer_t orx_steer;
  logic ref_locked;
  logic [CHAINS-1:0] lut_sat;
  logic gain_extremes_valid;
  loop_gain_t jmin;
  loop_gain_t jmax;
  fp32_t [CHAINS-1:0] noise_energy;
  peak_power_t [CHAINS-1:0][1:0] bank_peak;
  align_update_t align_update;
  align_update_t align_store;
  logic [REJECT_REASONS-1:0][REJECT_COUNT_W-1:0] reject_count;
  logic [CORR_SAT_COUNT_W-1:0] corr_sat_count;
  search_window_t search_window;
  logic align_fixed;
  logic align_start;
  logic align_busy;
  logic align_done;
  logic align_fail;
  err_e align_err;
  logic [STEP_W-1:0] auto_step;
  logic auto_step_valid;
  logic slope_busy;
  logic [CHAINS-1:0][1:0] slope_valid;
  logic slope_rd;
  logic slope_wr;
  logic [CHAIN_W-1:0] slope_chain;
  logic slope_bank;
  logic [NODE_W-1:0] slope_node;
  logic [BIN_SLOPE_W-1:0] slope_wdata;
  logic [BIN_SLOPE_W-1:0] slope_rd_data;
  bank_status_t [CHAINS-1:0] seq_bank_status;

  ozk_regs #(
      .CHAINS        (CHAINS),
      .BRANCHES      (BRANCHES),
      .ORX_WIDTH     (ORX_WIDTH),
      .LUT_RD_LATENCY(ACT_LUT_RD_LATENCY)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_irq            (o_irq),
      .o_ilc_cfg        (ilc_cfg),
      .o_cap_cfg        (cap_cfg),
      .o_solver_cfg     (solver_cfg),
      .o_align          (align),
      .o_loop_jmax      (loop_jmax),
      .o_margin         (margin),
      .o_strobe_timeout (strobe_timeout),
      .o_timer_interval (timer_interval),
      .o_auto_track     (auto_track),
      .o_auto_monitor   (auto_monitor),
      .o_auto_chains    (auto_chains),
      .o_nmse_alarm     (nmse_alarm),
      .o_peak_tolerance (peak_tolerance),
      .o_peak_limit     (peak_limit),
      .o_branch_cfg     (branch_cfg),
      .o_coeff_map      (coeff_map),
      .o_orx_sel        (orx_request),
      .o_job_cmd        (job_cmd),
      .i_job_status     (job_status),
      .i_log            (seq_log),
      .i_job_done       (job_done),
      .i_job_error      (job_error),
      .i_nmse_alarm     (nmse_alarm_hit),
      .i_nmse           (nmse),
      .i_align          (align_store),
      .i_reject_count   (reject_count),
      .i_corr_sat_count (corr_sat_count),
      .i_extremes_valid (gain_extremes_valid),
      .i_extremes_chain (align_update.chain),
      .i_jmin           (jmin),
      .i_jmax           (jmax),
      .i_noise_energy   (noise_energy),
      .i_bank_peak      (bank_peak),
      .o_search_window  (search_window),
      .o_align_fixed    (align_fixed),
      .i_orx_steer      (orx_steer),
      .i_ref_locked     (ref_locked),
      .o_ref_written    (ref_written),
      .i_live_sel       (live_sel),
      .i_drain          (drain),
      .i_guard_hit      (guard_hit),
      .i_timeout_hit    (timeout_hit),
      .i_lut_sat        (lut_sat),
      .o_lut_rd_en      (regs_lut_rd_en),
      .o_lut_rd_bank    (regs_lut_rd_bank),
      .o_lut_rd_branch  (regs_lut_rd_branch),
      .o_lut_rd_node    (regs_lut_rd_node),
      .i_lut_rd_data    (lut_rd_data),
      .o_apb_lut_wr     (apb_lut_wr),
      .o_apb_lut_chain  (apb_lut_chain),
      .o_apb_theta_req  (apb_theta_req),
      .o_apb_theta_we   (apb_theta_we),
      .o_apb_theta_chain(apb_theta_chain),
      .o_apb_theta_bank (apb_theta_bank),
      .o_apb_theta_coeff(apb_theta_coeff),
      .o_apb_theta_imag (apb_theta_imag),
      .o_apb_theta_wdata(apb_theta_wdata),
      .i_apb_theta_rdata(apb_theta_rdata),
      .o_enable_wr      (enable_wr),
      .o_enable_chain   (enable_chain),
      .o_enable_value   (enable_value),
      .o_discard        (discard),
      .o_config_clear   (config_clear),
      .o_config_chain   (config_chain),
      .i_bank_status    (bank_status),
      .i_bank_log       (bank_log),
      .i_slope_busy     (slope_busy),
      .i_slope_valid    (slope_valid),
      .o_slope_rd       (slope_rd),
      .o_slope_wr       (slope_wr),
      .o_slope_chain    (slope_chain),
      .o_slope_bank     (slope_bank),
      .o_slope_node     (slope_node),
      .o_slope_wdata    (slope_wdata),
      .i_slope_rd_data  (slope_rd_data),
      .o_cap_req        (cap_apb_req),
      .i_cap_rsp        (cap_apb_rsp)
  );

  // sequencer
  logic job_busy;
  logic [CHAIN_W-1:0] job_chain;
  logic job_bypass;
  bank_op_e job_op;
  logic job_op_done;
  logic job_op_ok;
  ilc_cfg_t job_ilc_cfg;
  cap_cfg_t job_cap_cfg;
  solver_cfg_t job_solver_cfg;
  align_t job_align;
  logic steer_kick;
  logic steer_ready;
  logic cap_start;
  logic cap_abort;
  cap_mode_e cap_mode;
  logic cap_use_strobe;
  logic [3:0] cap_log2_n;
  logic [2:0] cap_log2_l;
  logic cap_busy;
  logic cap_done;
  logic cap_fail;
  err_e cap_err;
  logic play_start;
  cap_mem_e play_source;
  logic play_stop;
  logic play_new;
  cap_mem_e play_buffer;
  logic [CAP_INDEX_W-1:0] play_index;
  logic play_active;
  logic pass_start;
  logic pass_abort;
  ilc_pass_e pass_kind;
  logic [ILC_ITER_W-1:0] pass_iteration;
  cap_mem_e pass_src;
  cap_mem_e pass_dst;
  cap_mode_e pass_mode;
  logic [2:0] pass_log2_l;
  logic pass_busy;
  logic pass_done;
  logic pass_fail;
  err_e pass_err;
  logic cond_busy;
  fp32_t err_norm;
  fp32_t ref_norm;
  logic gram_start;
  logic fit_start;
  solve_mode_e fit_mode;
  cap_mem_e fit_rhs_mem;
  logic fit_abort;
  logic fit_busy;
  logic fit_writing;
  logic fit_done;
  logic fit_fail;
  err_e fit_err;
  phase_e fit_phase;

  ozk_seq #(
      .CHAINS(CHAINS)
  ) u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_cmd        (job_cmd),
      .i_ilc_cfg        (ilc_cfg),
      .i_cap_cfg        (cap_cfg),
      .i_solver_cfg     (solver_cfg),
      .i_align          (align),
      .i_margin         (margin),
      .i_nmse_alarm     (nmse_alarm),
      .i_peak_tolerance (peak_tolerance),
      .i_timer_interval (timer_interval),
      .i_auto_track     (auto_track),
      .i_auto_monitor   (auto_monitor),
      .i_auto_chains    (auto_chains),
      .i_strobe_timeout (strobe_timeout),
      .i_align_fixed    (align_fixed),
      .o_ilc_cfg        (job_ilc_cfg),
      .o_cap_cfg        (job_cap_cfg),
      .o_solver_cfg     (job_solver_cfg),
      .o_align          (job_align),
      .o_job_status     (job_status),
      .o_log            (seq_log),
      .o_job_done       (job_done),
      .o_job_error      (job_error),
      .o_nmse_alarm     (nmse_alarm_hit),
      .o_nmse           (nmse),
      .o_noise_energy   (noise_energy),
      .o_bank_peak      (bank_peak),
      .o_orx_steer      (orx_steer),
      .o_ref_locked     (ref_locked),
      .i_ref_written    (ref_written),
      .i_bank_status    (seq_bank_status),
      .i_act_sel        (live_sel),
      .i_act_drain      (drain),
      .i_tap            (tap),
      .o_job_busy       (job_busy),
      .o_job_chain      (job_chain),
      .o_job_bypass     (job_bypass),
      .o_bank_op        (job_op),
      .i_bank_op_done   (job_op_done),
      .i_bank_op_ok     (job_op_ok),
      .o_src_play       (src_play),
      .o_steer_req      (steer_kick),
      .i_steer_ready    (steer_ready),
      .o_cap_start      (cap_start),
      .o_cap_abort      (cap_abort),
      .o_cap_mode       (cap_mode),
      .o_cap_use_strobe (cap_use_strobe),
      .o_cap_log2_n     (cap_log2_n),
      .o_cap_log2_l     (cap_log2_l),
      .i_cap_busy       (cap_busy),
      .i_cap_done       (cap_done),
      .i_cap_fail       (cap_fail),
      .i_cap_err        (cap_err),
      .o_align_start    (align_start),
      .i_align_busy     (align_busy),
      .i_align_done     (align_done),
      .i_align_fail     (align_fail),
      .i_align_err      (align_err),
      .i_align_update   (align_update),
      .o_align_update   (align_store),
      .o_play_start     (play_start),
      .o_play_source    (play_source),
      .o_play_stop      (play_stop),
      .i_play_new       (play_new),
      .i_play_active    (play_active),
      .i_play_buffer    (play_buffer),
      .o_pass_start     (pass_start),
      .o_pass_kind      (pass_kind),
      .o_pass_iteration (pass_iteration),
      .o_pass_src       (pass_src),
      .o_pass_dst       (pass_dst),
      .o_pass_mode      (pass_mode),
      .o_pass_log2_l    (pass_log2_l),
      .o_pass_abort     (pass_abort),
      .i_pass_busy      (pass_busy),
      .i_pass_done      (pass_done),
      .i_pass_fail      (pass_fail),
      .i_pass_err       (pass_err),
      .i_cond_busy      (cond_busy),
      .i_err_norm       (err_norm),
      .i_ref_norm       (ref_norm),
      .i_auto_step      (auto_step),
      .i_auto_step_valid(auto_step_valid),
      .o_gram_start     (gram_start),
      .o_fit_start      (fit_start),
      .o_fit_mode       (fit_mode),
      .o_fit_rhs_mem    (fit_rhs_mem),
      .o_fit_abort      (fit_abort),
      .i_fit_busy       (fit_busy),
      .i_fit_writing    (fit_writing),
      .i_fit_done       (fit_done),
      .i_fit_fail       (fit_fail),
      .i_fit_err        (fit_err),
      .i_fit_phase      (fit_phase)
  );

  // bank manager
  lut_write_t job_lut_wr;
  logic [CHAIN_W-1:0] job_lut_chain;
  logic job_theta_req;
  logic job_theta_we;
  logic [CHAIN_W-1:0] job_theta_chain;
  logic job_theta_bank;
  logic [COEFF_W-1:0] job_theta_coeff;
  cfp32_t job_theta_wdata;
  logic job_theta_gnt;
  logic job_theta_rvalid;
  cfp32_t job_theta_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // the LUT generator takes the shadow bank from the status instead
  logic job_op_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  ozk_bank_mgr #(
      .CHAINS  (CHAINS),
      .BRANCHES(BRANCHES)
  ) u_bank_mgr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_arm             (arm),
      .o_arm_sel         (arm_sel),
      .o_arm_now         (arm_now),
      .o_withdraw        (withdraw),
      .i_ack             (ack),
      .i_live_sel        (live_sel),
      .i_armed           (armed),
      .i_drain           (drain),
      .o_lut_wr          (lut_wr),
      .i_apb_lut_wr      (apb_lut_wr),
      .i_apb_lut_chain   (apb_lut_chain),
      .i_apb_theta_req   (apb_theta_req),
      .i_apb_theta_we    (apb_theta_we),
      .i_apb_theta_chain (apb_theta_chain),
      .i_apb_theta_bank  (apb_theta_bank),
      .i_apb_theta_coeff (apb_theta_coeff),
      .i_apb_theta_imag  (apb_theta_imag),
      .i_apb_theta_wdata (apb_theta_wdata),
      .o_apb_theta_rdata (apb_theta_rdata),
      .i_enable_wr       (enable_wr),
      .i_enable_chain    (enable_chain),
      .i_enable_value    (enable_value),
      .i_discard         (discard),
      .i_config_clear    (config_clear),
      .i_config_chain    (config_chain),
      .o_status          (bank_status),
      .o_log             (bank_log),
      .i_job_busy        (job_busy),
      .i_job_chain       (job_chain),
      .i_job_bypass      (job_bypass),
      .i_job_op          (job_op),
      .i_job_op_chain    (job_chain),
      .o_job_op_done     (job_op_done),
      .o_job_op_ok       (job_op_ok),
      .o_job_op_bank     (job_op_bank),
      .i_job_lut_wr      (job_lut_wr),
      .i_job_lut_chain   (job_lut_chain),
      .i_job_theta_req   (job_theta_req),
      .i_job_theta_we    (job_theta_we),
      .i_job_theta_chain (job_theta_chain),
      .i_job_theta_bank  (job_theta_bank),
      .i_job_theta_coeff (job_theta_coeff),
      .i_job_theta_wdata (job_theta_wdata),
      .o_job_theta_gnt   (job_theta_gnt),
      .o_job_theta_rvalid(job_theta_rvalid),
      .o_job_theta_rdata (job_theta_rdata)
  );

  // observation
  orx_stream_t orx;
  logic [CHAIN_W-1:0] orx_sel;
  logic steer_req;
  logic play_restart;
  logic cond_start;
  cap_mem_e cond_play_buffer;
  logic [3:0] cond_log2_n;
  cap_mode_e cond_mode;
  logic [2:0] cond_log2_l;
  cond_stream_t cond;
  cap_req_t cap_play_req;
  cap_rsp_t cap_play_rsp;
  cap_req_t cap_pass_req;
  cap_rsp_t cap_pass_rsp;
  cap_req_t cap_corr_req;
  cap_rsp_t cap_corr_rsp;
  /* verilator lint_off UNUSEDSIGNAL */
  // observation status that nothing reads yet, and the slip hooks the unit serves itself
  orx_stream_t rep;
  logic [CAP_INDEX_W-1:0] rep_index;
  logic rep_first;
  logic rep_last;
  logic rep_decide;
  reject_e cap_reason;
  logic obs_bank;
  logic [1:0] slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // A narrow ORx port is placed in the upper bits of the 14-bit sample. The
  // overrange flags count only with a valid pair, as the gap is its own reason.
  always_comb begin
    orx.valid = i_orx_valid;
    orx.over  = i_orx_valid ? i_orx_over : '0;
    for (int lane = 0; lane < 2; lane++) begin
      orx.pair[lane].i = orx_sample_t'(i_orx_pair[(2*lane+1)*ORX_WIDTH+:ORX_WIDTH]) <<<
          (ORX_W - ORX_WIDTH);
      orx.pair[lane].q = orx_sample_t'(i_orx_pair[2*lane*ORX_WIDTH+:ORX_WIDTH]) <<<
          (ORX_W - ORX_WIDTH);
    end
  end

  // The job kicks the steering once, so the receiver settles even when the
  // chain was already selected after reset.
  assign steer_req = steer_kick || orx_request != orx_sel;

  // The playback position is delayed to the actuator input stage, where the
  // chain taps are taken, so one loop delay serves averaged and live captures.
  // A capture counts its settle from the later of the playback's signal change
  // and the flip of the chain being played, so no pair of the old selection
  // is scored.
  logic [CAP_INDEX_W-1:0] play_index_r;
  logic play_valid_r;
  logic play_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      play_valid_r <= 1'b0;
      play_new_r   <= 1'b0;
    end else begin
      play_valid_r <= play.valid;
      play_new_r   <= play_new;
    end
  end

  always_ff @(posedge i_clk) begin
    play_index_r <= play_index;
  end

  assign play_restart = play_new_r || |(ack & src_play);

  ozk_observation #(
      .CHAINS(CHAINS)
  ) u_observation (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cap_cfg            (job_cap_cfg),
      .i_align              (job_align),
      .i_orx                (orx),
      .i_tap                (tap),
      .i_steer_req          (steer_req),
      .i_steer_chain        (orx_request),
      .o_orx_sel            (orx_sel),
      .o_steer_ready        (steer_ready),
      .i_play_index         (play_index_r),
      .i_play_valid         (play_valid_r),
      .i_play_new           (play_restart),
      .i_cap_start          (cap_start),
      .i_cap_abort          (cap_abort),
      .i_cap_mode           (cap_mode),
      .i_cap_log2_n         (cap_log2_n),
      .i_cap_log2_l         (cap_log2_l),
      .i_cap_chain          (job_chain),
      .i_cap_use_strobe     (cap_use_strobe),
      .o_cap_busy           (cap_busy),
      .o_cap_done           (cap_done),
      .o_cap_fail           (cap_fail),
      .o_cap_err            (cap_err),
      .o_cap_reason         (cap_reason),
      .o_reject_count       (reject_count),
      .o_obs_bank           (obs_bank),
      .o_rep                (rep),
      .o_rep_index          (rep_index),
      .o_rep_first          (rep_first),
      .o_rep_last           (rep_last),
      .o_rep_decide         (rep_decide),
      .i_align_start        (align_start),
      .i_search_window      (search_window),
      .o_align_busy         (align_busy),
      .o_align_done         (align_done),
      .o_align_fail         (align_fail),
      .o_align_err          (align_err),
      .o_align_update       (align_update),
      .i_amp_threshold      (job_ilc_cfg.amp_threshold),
      .o_gain_extremes_valid(gain_extremes_valid),
      .o_jmin               (jmin),
      .o_jmax               (jmax),
      .i_cond_start         (cond_start),
      .i_cond_play_buffer   (cond_play_buffer),
      .i_cond_log2_n        (cond_log2_n),
      .i_cond_mode          (cond_mode),
      .i_cond_log2_l        (cond_log2_l),
      .o_cond               (cond),
      .o_cond_busy          (cond_busy),
      .i_cap_play_req       (cap_play_req),
      .o_cap_play_rsp       (cap_play_rsp),
      .i_cap_pass_req       (cap_pass_req),
      .o_cap_pass_rsp       (cap_pass_rsp),
      .i_cap_apb_req        (cap_apb_req),
      .o_cap_apb_rsp        (cap_apb_rsp),
      .i_cap_corr_req       (cap_corr_req),
      .o_cap_corr_rsp       (cap_corr_rsp),
      .o_slot               (slot)
  );

  assign o_orx_sel = orx_sel;

  // ILC engine
  loop_gain_t job_loop_jmax;

  always_comb begin
    job_loop_jmax = loop_jmax[0];
    for (int c = 0; c < CHAINS; c++) begin
      if (job_chain == CHAIN_W'(c)) job_loop_jmax = loop_jmax[c];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // steps and halvings are status the registers do not map yet
  logic [STEP_W-1:0] step_used;
  logic [ILC_HALVING_W-1:0] halvings;
  /* verilator lint_on UNUSEDSIGNAL */

  ozk_ilc u_ilc (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_abort              (pass_abort),
      .i_play_start         (play_start),
      .i_play_source        (play_source),
      .i_play_log2_n        (job_ilc_cfg.log2_n),
      .i_play_stop          (play_stop),
      .o_play               (play),
      .o_play_index         (play_index),
      .o_play_new           (play_new),
      .o_play_active        (play_active),
      .o_play_buffer        (play_buffer),
      .o_cap_play_req       (cap_play_req),
      .i_cap_play_rsp       (cap_play_rsp),
      .o_cap_pass_req       (cap_pass_req),
      .i_cap_pass_rsp       (cap_pass_rsp),
      .o_cond_start         (cond_start),
      .o_cond_play_buffer   (cond_play_buffer),
      .o_cond_log2_n        (cond_log2_n),
      .o_cond_mode          (cond_mode),
      .o_cond_log2_l        (cond_log2_l),
      .i_cond               (cond),
      .i_pass_start         (pass_start),
      .i_pass_kind          (pass_kind),
      .i_pass_iteration     (pass_iteration),
      .i_pass_src           (pass_src),
      .i_pass_dst           (pass_dst),
      .i_pass_log2_n        (job_ilc_cfg.log2_n),
      .i_pass_log2_l        (pass_log2_l),
      .i_pass_mode          (pass_mode),
      .i_cfg                (job_ilc_cfg),
      .i_align              (job_align),
      .o_pass_busy          (pass_busy),
      .o_pass_done          (pass_done),
      .o_pass_fail          (pass_fail),
      .o_pass_err           (pass_err),
      .o_err_norm           (err_norm),
      .o_ref_norm           (ref_norm),
      .o_step_used          (step_used),
      .o_halvings           (halvings),
      .i_gain_extremes_valid(gain_extremes_valid),
      .i_jmin               (jmin),
      .i_jmax               (jmax),
      .i_loop_jmax          (job_loop_jmax),
      .o_auto_step          (auto_step),
      .o_auto_step_valid    (auto_step_valid)
  );

  // correlator, solver and LUT generator
  if (HAS_SOLVER) begin : g_fit
    branch_cfg_t [BRANCHES-1:0] job_branch_cfg;
    coeff_map_t [COEFFS-1:0] job_coeff_map;
    bank_status_t job_status_bank;
    logic fit_lut_sat;

    // a job's chain cannot change its datapath configuration while it runs
    always_comb begin
      job_branch_cfg  = branch_cfg[0];
      job_coeff_map   = coeff_map[0];
      job_status_bank = bank_status[0];
      for (int c = 0; c < CHAINS; c++) begin
        if (job_chain == CHAIN_W'(c)) begin
          job_branch_cfg  = branch_cfg[c];
          job_coeff_map   = coeff_map[c];
          job_status_bank = bank_status[c];
        end
      end
    end

    ozk_seq_fit #(
        .BRANCHES(BRANCHES)
    ) u_fit (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_gram_start    (gram_start),
        .i_start         (fit_start),
        .i_mode          (fit_mode),
        .i_rhs_mem       (fit_rhs_mem),
        .i_abort         (fit_abort),
        .i_log2_n        (job_ilc_cfg.log2_n),
        .i_chain         (job_chain),
        .i_solver_cfg    (job_solver_cfg),
        .i_branch_cfg    (job_branch_cfg),
        .i_coeff_map     (job_coeff_map),
        .i_bank_status   (job_status_bank),
        .o_busy          (fit_busy),
        .o_writing       (fit_writing),
        .o_done          (fit_done),
        .o_fail          (fit_fail),
        .o_err           (fit_err),
        .o_phase         (fit_phase),
        .o_lut_sat       (fit_lut_sat),
        .o_corr_sat_count(corr_sat_count),
        .o_cap_req       (cap_corr_req),
        .i_cap_rsp       (cap_corr_rsp),
        .o_lut_wr        (job_lut_wr),
        .o_lut_chain     (job_lut_chain),
        .o_theta_req     (job_theta_req),
        .o_theta_we      (job_theta_we),
        .o_theta_chain   (job_theta_chain),
        .o_theta_bank    (job_theta_bank),
        .o_theta_coeff   (job_theta_coeff),
        .o_theta_wdata   (job_theta_wdata),
        .i_theta_gnt     (job_theta_gnt),
        .i_theta_rvalid  (job_theta_rvalid),
        .i_theta_rdata   (job_theta_rdata)
    );

    for (genvar c = 0; c < CHAINS; c++) begin : g_sat
      assign lut_sat[c] = fit_lut_sat && job_chain == CHAIN_W'(c);
    end

    assign lut_rd_en = regs_lut_rd_en;
    assign lut_rd_bank = regs_lut_rd_bank;
    assign lut_rd_branch = regs_lut_rd_branch;
    assign lut_rd_node = regs_lut_rd_node;

    // no slope tables in this build, the register block leaves the window unmapped
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_slope;
    assign unused_slope = ^{slope_rd, slope_wr, slope_chain, slope_bank, slope_node, slope_wdata};
    /* verilator lint_on UNUSEDSIGNAL */
    assign seq_bank_status = bank_status;
    assign slope_busy = 1'b0;
    assign slope_valid = '0;
    assign slope_rd_data = '0;
  end else begin : g_bin_fit
    /* verilator lint_off UNUSEDSIGNAL */
    // the bin fitter has no Gram step, no theta and only mu of the solver settings
    logic unused_fit;
    assign unused_fit = ^{gram_start, job_theta_gnt, job_theta_rvalid, job_theta_rdata,
        job_solver_cfg, coeff_map};
    /* verilator lint_on UNUSEDSIGNAL */

    logic shadow_bank;
    logic live_bank;

    always_comb begin
      shadow_bank = bank_status[0].shadow;
      live_bank   = bank_status[0].live == SEL_BANK1;
      for (int c = 0; c < CHAINS; c++) begin
        if (job_chain == CHAIN_W'(c)) begin
          shadow_bank = bank_status[c].shadow;
          live_bank   = bank_status[c].live == SEL_BANK1;
        end
      end
    end

    // live LUT read, granted on clocks the register block leaves free
    logic fit_lut_rd_req;
    logic fit_lut_rd_bank;
    logic [NODE_W-1:0] fit_lut_rd_node;
    logic fit_lut_rd_gnt;
    lut_entry_t fit_lut_rd_data;

    assign fit_lut_rd_gnt = fit_lut_rd_req && regs_lut_rd_en == '0;

    always_comb begin
      lut_rd_en = regs_lut_rd_en;
      lut_rd_bank = regs_lut_rd_bank;
      lut_rd_branch = regs_lut_rd_branch;
      lut_rd_node = regs_lut_rd_node;
      fit_lut_rd_data = lut_rd_data[0];
      for (int c = 0; c < CHAINS; c++) begin
        if (job_chain == CHAIN_W'(c)) begin
          fit_lut_rd_data = lut_rd_data[c];
          if (fit_lut_rd_gnt) begin
            lut_rd_en[c]   = 1'b1;
            lut_rd_bank[c] = fit_lut_rd_bank;
          end
        end
      end
      if (fit_lut_rd_gnt) begin
        lut_rd_branch = '0;
        lut_rd_node   = fit_lut_rd_node;
      end
    end

    logic [CORR_SAT_COUNT_W-1:0] sat_count;
    logic fit_slope_en;
    logic fit_slope_we;
    logic [CHAIN_W-1:0] fit_slope_chain;
    logic fit_slope_bank;
    logic [NODE_W-1:0] fit_slope_node;
    logic [BIN_SLOPE_W-1:0] fit_slope_wdata;
    logic fit_slope_complete;

    ozk_bin_fit #(
        .CHAINS(CHAINS)
    ) u_bin_fit (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_start         (fit_start),
        .i_abort         (fit_abort),
        .i_mode          (fit_mode),
        .i_chain         (job_chain),
        .i_play_buffer   (fit_rhs_mem),
        .i_log2_n        (job_ilc_cfg.log2_n),
        .i_bank          (shadow_bank),
        .i_live_bank     (live_bank),
        .i_amp_threshold (job_ilc_cfg.track_threshold),
        .i_mu            (job_solver_cfg.mu),
        .o_busy          (fit_busy),
        .o_done          (fit_done),
        .o_fail          (fit_fail),
        .o_err           (fit_err),
        .o_sat_count     (sat_count),
        .o_cap_req       (cap_corr_req),
        .i_cap_rsp       (cap_corr_rsp),
        .o_lut_rd_req    (fit_lut_rd_req),
        .o_lut_rd_bank   (fit_lut_rd_bank),
        .o_lut_rd_node   (fit_lut_rd_node),
        .i_lut_rd_gnt    (fit_lut_rd_gnt),
        .i_lut_rd_data   (fit_lut_rd_data),
        .o_lut_wr        (job_lut_wr),
        .i_slope_valid   (slope_valid),
        .o_slope_en      (fit_slope_en),
        .o_slope_we      (fit_slope_we),
        .o_slope_chain   (fit_slope_chain),
        .o_slope_bank    (fit_slope_bank),
        .o_slope_node    (fit_slope_node),
        .o_slope_wdata   (fit_slope_wdata),
        .o_slope_complete(fit_slope_complete),
        .i_slope_rdata   (slope_rd_data)
    );

    // slope tables, one per chain and bank
    ozk_bin_slope #(
        .CHAINS(CHAINS)
    ) u_bin_slope (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_job_en      (fit_slope_en),
        .i_job_we      (fit_slope_we),
        .i_job_chain   (fit_slope_chain),
        .i_job_bank    (fit_slope_bank),
        .i_job_node    (fit_slope_node),
        .i_job_wdata   (fit_slope_wdata),
        .i_job_complete(fit_slope_complete),
        .o_rdata       (slope_rd_data),
        .i_apb_rd      (slope_rd),
        .i_apb_wr      (slope_wr),
        .i_apb_chain   (slope_chain),
        .i_apb_bank    (slope_bank),
        .i_apb_node    (slope_node),
        .i_apb_wdata   (slope_wdata),
        .i_bank_status (bank_status),
        .i_discard     (discard),
        .i_config_clear(config_clear),
        .i_config_chain(config_chain),
        .o_valid       (slope_valid)
    );

    assign slope_busy = fit_busy;

    // A Small-cell set has no theta. It can seed a TRACK when its bank holds
    // a valid slope table, so the sequencer reads the slope-valid flags where
    // the Macro build has the theta-valid ones.
    always_comb begin
      seq_bank_status = bank_status;
      for (int c = 0; c < CHAINS; c++) begin
        seq_bank_status[c].theta_valid = slope_valid[c];
      end
    end

    assign fit_writing = fit_busy;
    assign fit_phase = PHASE_FIT;
    assign corr_sat_count = '0;
    assign job_lut_chain = job_chain;
    assign job_theta_req = 1'b0;
    assign job_theta_we = 1'b0;
    assign job_theta_chain = '0;
    assign job_theta_bank = 1'b0;
    assign job_theta_coeff = '0;
    assign job_theta_wdata = '0;

    // saturated nodes, one count pulse each as in the Macro build
    logic [CORR_SAT_COUNT_W-1:0] sat_left_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sat_left_r <= '0;
      end else if (fit_done) begin
        sat_left_r <= sat_count;
      end else if (sat_left_r != '0) begin
        sat_left_r <= sat_left_r - 1'b1;
      end
    end

    for (genvar c = 0; c < CHAINS; c++) begin : g_sat
      assign lut_sat[c] = sat_left_r != '0 && job_chain == CHAIN_W'(c);
    end
  end

endmodule
