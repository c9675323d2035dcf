`include "ozk_tb_corner_tasks.svh"

  // Slip check with the loop delay near half a sample. IDENTIFY estimates the
  // alignment, so the chain keeps the lag pattern of its own delay search,
  // and the ORx is then one sample late for one repetition of the baseline.
  // The PA filters add about 0.086 samples to the ORx fraction, which the
  // plant fraction allows for.
  task automatic test_slip_half(input real loop_frac);
    localparam real PA_GROUP_DELAY = 0.086;
    err_e result;
    logic [31:0] word;
    logic [31:0] gain_i;
    logic [31:0] gain_q;
    bring_up(2048, 2, 1, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    u_plant.orx.set_frac(loop_frac - PA_GROUP_DELAY);
    info("loop_frac", $sformatf("%.3f", loop_frac));

    // estimate on, search window of 16 lags around the plant delay
    reg_write(REG_ILC_CTRL, 32'd1 | (32'd2 << 8) | (32'($clog2(samples)) << 12));
    reg_write(REG_CAP_SEARCH_WINDOW, (32'd16 << 16) | 32'(align_delay - 8));

    plan_repetition = '{1};
    plan_pair = '{0};
    plan_kind = '{EVENT_SLIP};
    run_baseline_capture(result);
    reg_read(chain_reg(chain, CH_ALIGN_DELAY), word);
    info("estimated_delay", $sformatf("%0d", word[9:0]));
    if (!word[31]) fail("CH_ALIGN_DELAY.KNOWN is clear after the estimate");
    reg_read(chain_reg(chain, CH_ALIGN_FRAC), word);
    info("estimated_frac", $sformatf("%.9f", real'(word[15:0]) / 65536.0));
    reg_read(chain_reg(chain, CH_ALIGN_GAIN_I), gain_i);
    reg_read(chain_reg(chain, CH_ALIGN_GAIN_Q), gain_q);
    info("estimated_c_re", $sformatf("%.12f", real'($signed(gain_i[23:0])) / GAIN_ONE));
    info("estimated_c_im", $sformatf("%.12f", real'($signed(gain_q[23:0])) / GAIN_ONE));
    expect_idle_chain(SEL_BYPASS, "after");
    finish($sformatf("baseline at loop fraction %.2f with one slipped repetition dumped", loop_frac), 1'b1);
  endtask
