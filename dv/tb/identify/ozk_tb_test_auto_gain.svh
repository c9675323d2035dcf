  // IDENTIFY with the automatic step at init gains from 1.0 down to 0.25,
  // each from bypass. The step must be 2 g / (Jmin + Jmax), inside the step
  // bound of the same Jmax, so no update pass may be rerun.

  localparam int AUTO_GAIN_ITERATIONS = 6;
  localparam int AUTO_GAIN_LOG2_L = 2;
  localparam real AUTO_GAIN_SNR_DB = 60.0;
  localparam real AUTO_GAIN_ORX_GAIN = 0.9;
  localparam longint unsigned AUTO_GAIN_JOB_LIMIT = 100000;
  localparam int AUTO_GAIN_SETTLE_LIMIT = 2048;
  localparam logic [15:0] AUTO_GAIN_INIT[4] = '{16'h2000, 16'h1000, 16'h0C00, 16'h0800};

  // a1, a2, then the one-sample memory terms b0, b1 of the Macro build
  localparam real AUTO_GAIN_POLY_RE[4] = '{-0.18, 0.04, 0.07, -0.03};
  localparam real AUTO_GAIN_POLY_IM[4] = '{0.07, -0.02, -0.025, 0.01};

  // step of the automatic-step rule, from the register words
  function automatic longint unsigned auto_step_word(longint unsigned init_gain, longint unsigned jmin,
                                                     longint unsigned jmax);
    longint unsigned quotient;
    if (jmin + jmax == 0) return 65535;
    quotient = (init_gain << 13) / (jmin + jmax);
    return quotient > 65535 ? 65535 : quotient;
  endfunction

  task automatic test_auto_gain();
    real poly_re[4];
    real poly_im[4];
    err_e result;
    logic [31:0] control;
    logic [31:0] word;
    logic [31:0] cand_err;
    logic [31:0] cand_ref;
    longint unsigned init_gain;
    longint unsigned jmin;
    longint unsigned jmax;
    longint unsigned step;
    longint unsigned expected;
    int reruns;
    int first_rerun;
    real rms;
    real loop_ratio;
    string prefix;
    string where;
    string clocks;
    string figures;

    chain = 0;
    open_files();
    poly_re = AUTO_GAIN_POLY_RE;
    poly_im = AUTO_GAIN_POLY_IM;
`ifdef OZK_TB_SMALL
    for (int k = 2; k < 4; k++) begin
      poly_re[k] = 0.0;
      poly_im[k] = 0.0;
    end
    configure_plant(1'b0, AUTO_GAIN_SNR_DB, 83 - 2 * (ACT_LATENCY - 1), 0.11, AUTO_GAIN_ORX_GAIN, 30.0);
`else
    configure_plant(1'b1, AUTO_GAIN_SNR_DB, 97 - 2 * (ACT_LATENCY - 1), 0.37, AUTO_GAIN_ORX_GAIN, 30.0);
`endif
    u_plant.pa[chain].set_polynomial(poly_re, poly_im);
    load_slow_signal("diverge_tones_1024", rms);
    u_plant.orx.signal_rms = rms * AUTO_GAIN_ORX_GAIN;
    info("poly", $sformatf("%.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f", poly_re[0], poly_im[0], poly_re[1],
                           poly_im[1], poly_re[2], poly_im[2], poly_re[3], poly_im[3]));
    info("loop_delay", $sformatf("%.2f", real'(2 * (ACT_LATENCY - 1) + u_plant.orx.delay) + u_plant.orx.frac));
    tracing = 1'b0;
    repeat (200) @(posedge clk);
    reg_write(REG_IRQ_ENABLE, 32'h3);
`ifndef OZK_TB_SMALL
    write_datapath(chain);
    reg_write(REG_SOLVER_LOADING, SOLVER_LOADING);
    relax_norm_limit();
`endif

    // MARGIN = 0 commits any candidate, and a bypass live set sets no drive
    // floor, so every job must end with ERR_NONE.
    reg_write(REG_MARGIN, 32'h0);
    control = 32'(AUTO_GAIN_ITERATIONS) | (32'd1 << 5) | (32'(AUTO_GAIN_LOG2_L) << 8) | (32'($clog2(samples)) << 12);
    reg_write(REG_ILC_CTRL, control);
    reg_read(REG_ILC_CTRL, word);
    info("ilc_ctrl", $sformatf("%h", word));
    if (word != control) fail($sformatf("ILC_CTRL reads %h, written %h", word, control));

    figures = "";
    foreach (AUTO_GAIN_INIT[n]) begin
      prefix = $sformatf("gain%0d_", n);
      where = $sformatf("init gain 0x%04h", AUTO_GAIN_INIT[n]);
      reg_write(REG_ILC_INIT_GAIN, 32'(AUTO_GAIN_INIT[n]));
      reg_write(chain_reg(chain, CH_ALIGN_STEP), 32'h0);
      run_traffic(samples, {prefix, "bypass"});
      settle_chain(SEL_BYPASS, AUTO_GAIN_SETTLE_LIMIT, where);
      read_log();
      clear_hooks();
      start_job(JOB_IDENTIFY, chain);
      wait_job(AUTO_GAIN_JOB_LIMIT, 1'b1, result);
      count_update_reruns(AUTO_GAIN_ITERATIONS, reruns, first_rerun);
      read_log();

      reg_read(REG_ILC_INIT_GAIN, word);
      init_gain = longint'(word[15:0]);
      reg_read(chain_reg(chain, CH_LOOP_GAIN), word);
      jmin = longint'(word[15:0]);
      jmax = longint'(word[31:16]);
      reg_read(chain_reg(chain, CH_ALIGN_STEP), word);
      step = longint'(word[15:0]);
      reg_read(chain_reg(chain, CH_ALIGN_DELAY), word);
      info({prefix, "align_delay"}, $sformatf("%0d %0d", word[31], word[9:0]));
      if (!word[31]) fail($sformatf("%s: CH_ALIGN_DELAY.KNOWN clear after IDENTIFY", where));
      reg_read(chain_reg(chain, CH_NMSE_CAND_ERR), cand_err);
      reg_read(chain_reg(chain, CH_NMSE_CAND_REF), cand_ref);
      expected = auto_step_word(init_gain, jmin, jmax);
      loop_ratio = init_gain == 0 ? 0.0 : real'(step * jmax) / (4096.0 * real'(init_gain));
      clocks = "";
      for (int k = 1; k <= AUTO_GAIN_ITERATIONS; k++) clocks = {clocks, $sformatf(" %0d", update_clocks[k])};

      info({prefix, "init_gain"}, $sformatf("%0d", init_gain));
      info({prefix, "loop_gain"}, $sformatf("%0d %0d", jmin, jmax));
      info({prefix, "step"}, $sformatf("%0d %0d", step, expected));
      info({prefix, "loop_ratio"}, $sformatf("%.4f", loop_ratio));
      info({prefix, "reruns"}, $sformatf("%0d %0d", reruns, first_rerun));
      info({prefix, "update_clocks"}, clocks.substr(1, clocks.len() - 1));
      info({prefix, "result"}, $sformatf("%0d", result));
      info({prefix, "job_clocks"}, $sformatf("%0d", last_job_clocks));
      info({prefix, "nmse_cand"}, $sformatf("%.2f", nmse_db(cand_err, cand_ref)));
      $display("%s: Jmin 0x%04h Jmax 0x%04h, step 0x%04h (expected 0x%04h), gamma*Jmax/g %.4f, %0d reruns, update clocks%s, code %0d, %0d clocks, candidate %.1f dB",
               where, jmin, jmax, step, expected, loop_ratio, reruns, clocks, result, last_job_clocks,
               nmse_db(cand_err, cand_ref));

      if (init_gain != longint'(AUTO_GAIN_INIT[n])) fail($sformatf("%s: ILC_INIT_GAIN reads 0x%04h", where, init_gain));
      if (jmax == 0) fail($sformatf("%s: CH_LOOP_GAIN.JMAX reads zero, no step bound applied", where));
      if (step != expected) fail($sformatf("%s: CH_ALIGN_STEP 0x%04h, expected 0x%04h from Jmin 0x%04h and Jmax 0x%04h",
                                           where, step, expected, jmin, jmax));
      if (step_over_bound(step, jmax, init_gain)) begin
        fail($sformatf("%s: step 0x%04h times Jmax 0x%04h exceeds the bound (init gain << 13)", where, step, jmax));
      end
      if (reruns != 0) fail($sformatf("%s: %0d update passes rerun, first in iteration %0d", where, reruns, first_rerun));
      for (int k = 1; k <= AUTO_GAIN_ITERATIONS; k++) begin
        if (update_clocks[k] == 0) fail($sformatf("%s: no update pass seen in iteration %0d", where, k));
      end
      if (result != ERR_NONE) fail($sformatf("%s: IDENTIFY ended with code %0d", where, result));
      if (log_has(ERR_DIVERGED)) fail($sformatf("%s: ERR_DIVERGED logged", where));
      if (!last_irq_status[IRQ_JOB_DONE]) fail($sformatf("%s: no JOB_DONE interrupt", where));
      figures = {figures, $sformatf(" 0x%04h: J 0x%04h to 0x%04h, step 0x%04h, gamma*Jmax/g %.3f, %0d reruns, code %0d;",
                                    init_gain, jmin, jmax, step, loop_ratio, reruns, result)};

      reg_write(chain_reg(chain, CH_CTRL), 32'h0);
      settle_chain(SEL_BYPASS, AUTO_GAIN_SETTLE_LIMIT, where);
    end
    finish({"init gain", figures}, 1'b0);
  endtask
