module ozk_tb_regs_header
  import ozk_pkg::*;
;

  import "DPI-C" function longint ozk_header_value(input string name);

  int checked;
  int failures;

  function automatic void expect_value(string name, longint value);
    longint header;
    header = ozk_header_value(name);
    checked++;
    if (header != value) begin
      $display("regs_header: %s is %0d in the header, %0d in the RTL", name, header, value);
      failures++;
    end
  endfunction

  // every value of an enum, named as in the header with the OZK_ prefix
  `define CHECK_ENUM(TYPE, SKIP) \
    begin \
      TYPE item; \
      item = item.first(); \
      forever begin \
        if (item.name() != SKIP) expect_value({"OZK_", item.name()}, longint'(item)); \
        if (item == item.last()) break; \
        item = item.next(); \
      end \
    end

  initial begin
    checked  = 0;
    failures = 0;

    // global registers
    expect_value("OZK_REG_ID", REG_ID);
    expect_value("OZK_REG_BUILD", REG_BUILD);
    expect_value("OZK_REG_IRQ_STATUS", REG_IRQ_STATUS);
    expect_value("OZK_REG_IRQ_ENABLE", REG_IRQ_ENABLE);
    expect_value("OZK_REG_JOB_CMD", REG_JOB_CMD);
    expect_value("OZK_REG_JOB_STATUS", REG_JOB_STATUS);
    expect_value("OZK_REG_JOB_CLOCKS", REG_JOB_CLOCKS);
    expect_value("OZK_REG_ILC_CTRL", REG_ILC_CTRL);
    expect_value("OZK_REG_ILC_STEP", REG_ILC_STEP);
    expect_value("OZK_REG_ILC_RHO", REG_ILC_RHO);
    expect_value("OZK_REG_ILC_INIT_GAIN", REG_ILC_INIT_GAIN);
    expect_value("OZK_REG_ILC_AMP_THRESHOLD", REG_ILC_AMP_THRESHOLD);
    expect_value("OZK_REG_ILC_PA_MAX", REG_ILC_PA_MAX);
    expect_value("OZK_REG_TRACK_AMP_THRESHOLD", REG_TRACK_AMP_THRESHOLD);
    expect_value("OZK_REG_CAP_CTRL", REG_CAP_CTRL);
    expect_value("OZK_REG_CAP_SETTLE", REG_CAP_SETTLE);
    expect_value("OZK_REG_CAP_WATCHDOG", REG_CAP_WATCHDOG);
    expect_value("OZK_REG_CAP_REJECT_LIMIT", REG_CAP_REJECT_LIMIT);
    expect_value("OZK_REG_CAP_BLANK_THRESHOLD", REG_CAP_BLANK_THRESHOLD);
    expect_value("OZK_REG_CAP_SLIP_COHERENCE", REG_CAP_SLIP_COHERENCE);
    expect_value("OZK_REG_CAP_WINDOW_PAGE", REG_CAP_WINDOW_PAGE);
    expect_value("OZK_REG_CAP_SEARCH_WINDOW", REG_CAP_SEARCH_WINDOW);
    expect_value("OZK_REG_SOLVER_LOADING", REG_SOLVER_LOADING);
    expect_value("OZK_REG_SOLVER_COND_LIMIT", REG_SOLVER_COND_LIMIT);
    expect_value("OZK_REG_SOLVER_NORM_LIMIT", REG_SOLVER_NORM_LIMIT);
    expect_value("OZK_REG_TRACK_MU", REG_TRACK_MU);
    expect_value("OZK_REG_MARGIN", REG_MARGIN);
    expect_value("OZK_REG_STROBE_TIMEOUT", REG_STROBE_TIMEOUT);
    expect_value("OZK_REG_TIMER_INTERVAL", REG_TIMER_INTERVAL);
    expect_value("OZK_REG_AUTO_CTRL", REG_AUTO_CTRL);
    expect_value("OZK_REG_NMSE_ALARM", REG_NMSE_ALARM);
    expect_value("OZK_REG_PEAK_TOLERANCE", REG_PEAK_TOLERANCE);
    expect_value("OZK_REG_CAP_REJECTS", REG_CAP_REJECTS);
    expect_value("OZK_REG_CORR_SAT_COUNT", REG_CORR_SAT_COUNT);
    expect_value("OZK_REG_LOG_STATUS", REG_LOG_STATUS);
    expect_value("OZK_REG_LOG_DATA", REG_LOG_DATA);

    // chain registers
    expect_value("OZK_CH_CTRL", CH_CTRL);
    expect_value("OZK_CH_STATUS", CH_STATUS);
    expect_value("OZK_CH_PEAK_LIMIT", CH_PEAK_LIMIT);
    expect_value("OZK_CH_GUARD_COUNT", CH_GUARD_COUNT);
    expect_value("OZK_CH_TIMEOUT_COUNT", CH_TIMEOUT_COUNT);
    expect_value("OZK_CH_LUT_SAT_COUNT", CH_LUT_SAT_COUNT);
    expect_value("OZK_CH_ALIGN_DELAY", CH_ALIGN_DELAY);
    expect_value("OZK_CH_ALIGN_FRAC", CH_ALIGN_FRAC);
    expect_value("OZK_CH_ALIGN_GAIN_I", CH_ALIGN_GAIN_I);
    expect_value("OZK_CH_ALIGN_GAIN_Q", CH_ALIGN_GAIN_Q);
    expect_value("OZK_CH_ALIGN_STEP", CH_ALIGN_STEP);
    expect_value("OZK_CH_LOOP_GAIN", CH_LOOP_GAIN);
    expect_value("OZK_CH_NMSE_LIVE_ERR", CH_NMSE_LIVE_ERR);
    expect_value("OZK_CH_NMSE_LIVE_REF", CH_NMSE_LIVE_REF);
    expect_value("OZK_CH_NMSE_CAND_ERR", CH_NMSE_CAND_ERR);
    expect_value("OZK_CH_NMSE_CAND_REF", CH_NMSE_CAND_REF);
    expect_value("OZK_CH_NOISE_ENERGY", CH_NOISE_ENERGY);
    expect_value("OZK_CH_PEAK_BANK0", CH_PEAK_BANK0);
    expect_value("OZK_CH_PEAK_BANK1", CH_PEAK_BANK1);
    expect_value("OZK_CH_BRANCH_CFG(0)", CH_BRANCH_CFG);
    expect_value("OZK_CH_BRANCH_CFG(1)", CH_BRANCH_CFG + 4);
    expect_value("OZK_CH_COEFF_MAP(0)", CH_COEFF_MAP);
    expect_value("OZK_CH_COEFF_MAP(1)", CH_COEFF_MAP + 4);
    expect_value("OZK_CH_BASE(0)", REG_CHAIN_BASE);
    expect_value("OZK_CH_BASE(1)", REG_CHAIN_BASE + REG_CHAIN_STRIDE);
    expect_value("OZK_CH_BASE(3)", REG_CHAIN_BASE + 3 * REG_CHAIN_STRIDE);

    // windows, identity and builds
    expect_value("OZK_WIN_THETA_BASE", WIN_THETA_BASE);
    expect_value("OZK_WIN_LUT_BASE", WIN_LUT_BASE);
    expect_value("OZK_WIN_SLOPE_BASE", WIN_SLOPE_BASE);
    expect_value("OZK_WIN_SLOPE(1, 1, 3)", WIN_SLOPE_BASE + 16'h0200 + 16'h0100 + 16'd12);
    expect_value("OZK_SLOPE_MASK", (longint'(1) << BIN_SLOPE_W) - 1);
    expect_value("OZK_WIN_CAP_BASE", WIN_CAP_BASE);
    expect_value("OZK_ID_VALUE", ID_VALUE);
    expect_value("OZK_MACRO_CHAINS", MACRO_CHAINS);
    expect_value("OZK_MACRO_BRANCHES", MACRO_BRANCHES);
    expect_value("OZK_MACRO_ORX_WIDTH", MACRO_ORX_WIDTH);
    expect_value("OZK_SMALL_CHAINS", SMALL_CHAINS);
    expect_value("OZK_SMALL_BRANCHES", SMALL_BRANCHES);
    expect_value("OZK_SMALL_ORX_WIDTH", SMALL_ORX_WIDTH);
    expect_value("OZK_COEFFS", COEFFS);
    expect_value("OZK_LUT_NODES", LUT_NODES);
    expect_value("OZK_BUILD_MACRO", BUILD_MACRO);
    expect_value("OZK_BUILD_SMALL", BUILD_SMALL);

    // interrupt bits
    expect_value("OZK_IRQ_STATUS_JOB_DONE_SHIFT", IRQ_JOB_DONE);
    expect_value("OZK_IRQ_STATUS_JOB_ERROR_SHIFT", IRQ_JOB_ERROR);
    expect_value("OZK_IRQ_STATUS_NMSE_ALARM_SHIFT", IRQ_NMSE_ALARM);
    expect_value("OZK_IRQ_STATUS_LOG_OVERFLOW_SHIFT", IRQ_LOG_OVERFLOW);

    // correlator saturation count field
    expect_value("OZK_CORR_SAT_COUNT_COUNT_SHIFT", 0);
    expect_value("OZK_CORR_SAT_COUNT_COUNT_MASK", (longint'(1) << CORR_SAT_COUNT_W) - 1);

    // codes
    `CHECK_ENUM(job_e, "JOB_NONE")
    `CHECK_ENUM(sel_e, "")
    `CHECK_ENUM(bank_state_e, "")
    `CHECK_ENUM(owner_e, "")
    `CHECK_ENUM(trial_e, "")
    `CHECK_ENUM(cap_mem_e, "")
    `CHECK_ENUM(phase_e, "")
    `CHECK_ENUM(err_e, "")

    if (failures == 0) begin
      $display("PASS regs_header: %0d header values equal the RTL package", checked);
    end else begin
      $display("FAIL regs_header: %0d of %0d header values differ from the RTL package", failures,
               checked);
    end
    $finish;
  end

endmodule
