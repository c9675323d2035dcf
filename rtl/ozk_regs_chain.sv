module ozk_regs_chain
  import ozk_pkg::*;
#(
    parameter int BRANCHES = MACRO_BRANCHES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [7:0] i_offset,
    input logic [31:0] i_wdata,
    input logic [3:0] i_strb,
    input logic i_write,
    output logic o_mapped,
    output err_e o_write_err,
    output logic [31:0] o_rdata,

    /* verilator lint_off UNUSEDSIGNAL */
    // the shadow window reaches this block through store_err
    input bank_status_t i_bank_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_job_owns,
    input sel_e i_live_sel,
    input logic i_drain,
    input logic i_guard_hit,
    input logic i_timeout_hit,
    input logic i_lut_sat,
    input logic [1:0] i_slope_valid,
    input logic i_align_wr,
    input align_t i_align,
    input logic i_nmse_wr,
    input logic i_nmse_candidate,
    input fp32_t i_nmse_error,
    input fp32_t i_nmse_reference,
    input logic i_loop_gain_wr,
    input loop_gain_t i_jmin,
    input loop_gain_t i_jmax,
    input fp32_t i_noise_energy,
    input peak_power_t [1:0] i_bank_peak,

    output logic o_enable_wr,
    output logic o_enable_value,
    output logic o_discard,
    output logic o_config_clear,
    output mag_t o_peak_limit,
    output align_t o_align,
    output loop_gain_t o_loop_jmax,
    output branch_cfg_t [BRANCHES-1:0] o_branch_cfg,
    output coeff_map_t [COEFFS-1:0] o_coeff_map
);

  localparam int COUNT_W = 32;
  localparam mag_t PEAK_LIMIT_RESET = 16'h7FFF;

  localparam int CTRL_DPD_EN = 0;
  localparam int CTRL_DISCARD = 1;
  localparam int ALIGN_KNOWN = 31;
  localparam int CFG_LAG_LSB = 8;
  localparam int MAP_ENABLE = 7;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // decode
  logic is_ctrl;
  logic is_status;
  logic is_peak;
  logic is_guard;
  logic is_timeout;
  logic is_lut_sat;
  logic is_align_delay;
  logic is_align_frac;
  logic is_align_gain_i;
  logic is_align_gain_q;
  logic is_align_step;
  logic is_nmse;
  logic is_loop_gain;
  logic is_noise;
  logic is_peak_bank0;
  logic is_peak_bank1;
  logic is_branch;
  logic is_map;
  logic [BRANCH_W-1:0] branch_index;
  logic [2:0] map_index;

  assign is_ctrl = i_offset == CH_CTRL;
  assign is_status = i_offset == CH_STATUS;
  assign is_peak = i_offset == CH_PEAK_LIMIT;
  assign is_guard = i_offset == CH_GUARD_COUNT;
  assign is_timeout = i_offset == CH_TIMEOUT_COUNT;
  assign is_lut_sat = i_offset == CH_LUT_SAT_COUNT;
  assign is_align_delay = i_offset == CH_ALIGN_DELAY;
  assign is_align_frac = i_offset == CH_ALIGN_FRAC;
  assign is_align_gain_i = i_offset == CH_ALIGN_GAIN_I;
  assign is_align_gain_q = i_offset == CH_ALIGN_GAIN_Q;
  assign is_align_step = i_offset == CH_ALIGN_STEP;
  assign is_nmse = i_offset[7:4] == CH_NMSE_LIVE_ERR[7:4];
  assign is_loop_gain = i_offset == CH_LOOP_GAIN;
  assign is_noise = i_offset == CH_NOISE_ENERGY;
  assign is_peak_bank0 = i_offset == CH_PEAK_BANK0;
  assign is_peak_bank1 = i_offset == CH_PEAK_BANK1;
  assign branch_index = i_offset[5:2];
  assign map_index = i_offset[4:2];
  assign is_branch = i_offset[7:6] == CH_BRANCH_CFG[7:6] && int'(branch_index) < BRANCHES;
  assign is_map = i_offset[7:5] == CH_COEFF_MAP[7:5];

  logic is_align;
  assign is_align = is_align_delay || is_align_frac || is_align_gain_i || is_align_gain_q ||
      is_align_step;

  logic is_measured;
  assign is_measured = is_loop_gain || is_noise || is_peak_bank0 || is_peak_bank1;

  assign o_mapped = is_ctrl || is_status || is_peak || is_guard || is_timeout || is_lut_sat ||
      is_align || is_nmse || is_measured || is_branch || is_map;

  // registers
  mag_t peak_limit_r;
  logic [COUNT_W-1:0] guard_count_r;
  logic [COUNT_W-1:0] timeout_count_r;
  logic [COUNT_W-1:0] lut_sat_count_r;
  align_t align_r;
  fp32_t [3:0] nmse_r;
  loop_gain_t jmin_r;
  loop_gain_t jmax_r;
  branch_cfg_t [BRANCHES-1:0] branch_cfg_r;
  coeff_map_t [COEFFS-1:0] coeff_map_r;

  logic [31:0] old_word;
  logic [31:0] new_word;

  always_comb begin
    old_word = '0;
    if (is_peak) old_word = 32'(peak_limit_r);
    if (is_align_delay) old_word = {align_r.known, 21'd0, align_r.delay};
    if (is_align_frac) old_word = 32'(align_r.frac);
    if (is_align_gain_i) old_word = 32'(unsigned'(align_r.gain_i));
    if (is_align_gain_q) old_word = 32'(unsigned'(align_r.gain_q));
    if (is_align_step) old_word = 32'(align_r.step);
    // The branch registers are selected by a loop instead of an index, because
    // the indexed form with one branch never finishes optimizing in Verilator 5.052.
    for (int k = 0; k < BRANCHES; k++) begin
      if (is_branch && int'(branch_index) == k) begin
        old_word = {20'd0, branch_cfg_r[k].lag, 4'd0, branch_cfg_r[k].delay};
      end
    end
    if (is_map) old_word = coeff_map_r[4*map_index+:4];
  end

  assign new_word = merge(old_word, i_wdata, i_strb);

  // write checks
  logic enable_set;
  logic discard_set;
  logic branch_too_long;
  logic map_bad_branch;

  assign enable_set = is_ctrl && i_strb[0] && i_wdata[CTRL_DPD_EN];
  assign discard_set = is_ctrl && i_strb[0] && i_wdata[CTRL_DISCARD];
  assign branch_too_long = 5'(new_word[TAP_W-1:0]) + 5'(new_word[CFG_LAG_LSB+:TAP_W]) > 5'(MAX_TAP);

  always_comb begin
    map_bad_branch = 1'b0;
    for (int j = 0; j < 4; j++) begin
      if (new_word[8*j+MAP_ENABLE] && int'(new_word[8*j+:BRANCH_W]) >= BRANCHES) begin
        map_bad_branch = 1'b1;
      end
    end
  end

  always_comb begin
    o_write_err = ERR_NONE;
    if (is_status || is_nmse || is_measured) begin
      o_write_err = ERR_REFUSED_WRITE;
    end else if (enable_set && i_bank_status.enable_refused) begin
      o_write_err = ERR_NO_COMMITTED;
    end else if ((is_branch && branch_too_long) || (is_map && map_bad_branch)) begin
      o_write_err = ERR_REFUSED_WRITE;
    end else if ((is_branch || is_map) && !i_bank_status.config_open) begin
      o_write_err = ERR_REFUSED_WRITE;
    end else if (is_align && i_job_owns) begin
      o_write_err = ERR_OWNED_STORE;
    end else if (discard_set && i_bank_status.store_err != ERR_NONE) begin
      o_write_err = i_bank_status.store_err;
    end else if (discard_set && i_job_owns) begin
      o_write_err = ERR_OWNED_STORE;
    end
  end

  // requests to the bank manager
  assign o_enable_wr = i_write && is_ctrl && i_strb[0];
  assign o_enable_value = i_wdata[CTRL_DPD_EN];
  assign o_discard = i_write && discard_set;
  assign o_config_clear = i_write && (is_branch || is_map) && |i_strb;

  // a counter is cleared by a write with at least one strobed byte
  logic count_clear;
  assign count_clear = i_write && |i_strb;

  function automatic logic [COUNT_W-1:0] count_next(logic [COUNT_W-1:0] count, logic clear,
                                                    logic event_hit);
    logic [COUNT_W-1:0] base;
    base = clear ? '0 : count;
    return (event_hit && base != '1) ? base + 1'b1 : base;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_limit_r <= PEAK_LIMIT_RESET;
      guard_count_r <= '0;
      timeout_count_r <= '0;
      lut_sat_count_r <= '0;
      align_r <= '0;
      nmse_r <= '0;
      jmin_r <= '0;
      jmax_r <= '0;
      branch_cfg_r <= '0;
      coeff_map_r <= '0;
    end else begin
      guard_count_r   <= count_next(guard_count_r, count_clear && is_guard, i_guard_hit);
      timeout_count_r <= count_next(timeout_count_r, count_clear && is_timeout, i_timeout_hit);
      lut_sat_count_r <= count_next(lut_sat_count_r, count_clear && is_lut_sat, i_lut_sat);

      if (i_write && is_peak) peak_limit_r <= new_word[MAG_W-1:0];

      // alignment, measured or preloaded
      if (i_align_wr) begin
        align_r <= i_align;
      end else if (i_write) begin
        if (is_align_delay) begin
          align_r.known <= new_word[ALIGN_KNOWN];
          align_r.delay <= new_word[ALIGN_DELAY_W-1:0];
        end
        if (is_align_frac) align_r.frac <= new_word[ALIGN_FRAC_W-1:0];
        if (is_align_gain_i) align_r.gain_i <= new_word[ALIGN_GAIN_W-1:0];
        if (is_align_gain_q) align_r.gain_q <= new_word[ALIGN_GAIN_W-1:0];
        if (is_align_step) align_r.step <= new_word[STEP_W-1:0];
      end

      if (i_nmse_wr) begin
        nmse_r[{i_nmse_candidate, 1'b0}] <= i_nmse_error;
        nmse_r[{i_nmse_candidate, 1'b1}] <= i_nmse_reference;
      end

      if (i_loop_gain_wr) begin
        jmin_r <= i_jmin;
        jmax_r <= i_jmax;
      end

      for (int k = 0; k < BRANCHES; k++) begin
        if (i_write && is_branch && int'(branch_index) == k) begin
          branch_cfg_r[k].delay <= new_word[TAP_W-1:0];
          branch_cfg_r[k].lag   <= new_word[CFG_LAG_LSB+:TAP_W];
        end
      end
      if (i_write && is_map) coeff_map_r[4*map_index+:4] <= new_word;
    end
  end

  // read mux
  logic [31:0] status_word;

  assign status_word = {
    8'd0,
    i_slope_valid,
    i_job_owns,
    i_bank_status.hold_valid && i_bank_status.hold_enable,
    i_bank_status.hold_valid,
    i_bank_status.theta_valid,
    i_drain,
    i_bank_status.change_armed,
    i_bank_status.shadow,
    i_bank_status.trial,
    i_bank_status.owner,
    i_bank_status.state,
    i_live_sel,
    i_bank_status.live
  };

  always_comb begin
    o_rdata = old_word;
    if (is_ctrl) o_rdata = 32'(i_bank_status.dpd_enabled);
    if (is_status) o_rdata = status_word;
    if (is_guard) o_rdata = guard_count_r;
    if (is_timeout) o_rdata = timeout_count_r;
    if (is_lut_sat) o_rdata = lut_sat_count_r;
    if (is_nmse) o_rdata = nmse_r[i_offset[3:2]];
    if (is_loop_gain) o_rdata = {jmax_r, jmin_r};
    if (is_noise) o_rdata = i_noise_energy;
    if (is_peak_bank0) o_rdata = i_bank_peak[0];
    if (is_peak_bank1) o_rdata = i_bank_peak[1];
  end

  assign o_peak_limit = peak_limit_r;
  assign o_align = align_r;
  assign o_loop_jmax = jmax_r;
  assign o_branch_cfg = branch_cfg_r;
  assign o_coeff_map = coeff_map_r;

`ifndef SYNTHESIS
  a_write_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> o_mapped && o_write_err == ERR_NONE);

  a_branch_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write && is_branch |=> 5'(branch_cfg_r[$past(
      branch_index
  )].delay) + 5'(branch_cfg_r[$past(
      branch_index
  )].lag) <= 5'(MAX_TAP));
`endif

endmodule
