`include "ozk_tb_align_tasks.svh"

  // The loop delay on the first and last lag of a 16-lag window is found,
  // and on either guard lag the estimate fails.
  localparam int SMALL_WINDOW_FIRST = 90;
  localparam int SMALL_WINDOW_LAGS = 16;
  localparam real SMALL_LAG_LIMIT = 0.5;

  task automatic test_small_out_of_window();
    int delays[4];
    bit in_window[4];
    err_e result;
    real error;
    string where;
    string figures;

    small_bring_up();
    tracing = 1'b0;
    u_plant.orx.set_frac(0.0);
    reg_write(REG_MARGIN, 32'h0);
    reg_write(REG_ILC_CTRL, 32'd1 | (32'd1 << 8) | (32'($clog2(samples)) << 12));
    set_window(SMALL_WINDOW_FIRST, SMALL_WINDOW_LAGS);
    run_traffic(samples, "bypass");

    // first lag, then its guard, the last lag and its guard
    delays = '{SMALL_WINDOW_FIRST, SMALL_WINDOW_FIRST - 1, SMALL_WINDOW_FIRST + SMALL_WINDOW_LAGS - 1,
               SMALL_WINDOW_FIRST + SMALL_WINDOW_LAGS};
    in_window = '{1'b1, 1'b0, 1'b1, 1'b0};
    figures = "";
    foreach (delays[n]) begin
      where = $sformatf("delay %0d", delays[n]);
      u_plant.orx.delay = delays[n] - 2 * (ACT_LATENCY - 1);

      // the first job commits the live set that the others must keep
      if (n == 0) begin
        clear_hooks();
        start_job(JOB_IDENTIFY, chain);
        wait_job(300000, 1'b1, result);
        read_log();
        if (result != ERR_NONE) fail($sformatf("%s: IDENTIFY ended with code %0d", where, result));
        expect_idle_chain(SEL_BANK0, where);
      end else if (in_window[n]) begin
        identify_to_update(100000, result);
        if (result != ERR_ABORTED || abort_phase >= 0) fail($sformatf("%s: IDENTIFY ended with code %0d before its update pass", where, result));
      end else begin
        read_log();
        clear_hooks();
        start_job(JOB_IDENTIFY, chain);
        wait_job(100000, 1'b1, result);
      end
      read_estimate($sformatf("edge%0d_", n));
      error = delay_error(loop_delay(0.0));
      info($sformatf("edge%0d", n), $sformatf("%0d %0d %.6f", delays[n], result, error));
      figures = {figures, $sformatf(" %0d: code %0d", delays[n], result)};

      if (in_window[n]) begin
        if (!estimate_known) fail($sformatf("%s: KNOWN clear after the estimate", where));
        if ((error < 0.0 ? -error : error) > SMALL_LAG_LIMIT) begin
          fail($sformatf("%s: estimate %0d + %.5f, plant %.5f", where, estimate_delay, estimate_frac, loop_delay(0.0)));
        end
        figures = {figures, $sformatf(" (error %.4f);", error)};
      end else begin
        expect_small_error(result, ERR_OUT_OF_WINDOW, PHASE_ALIGN, where);
        if (last_irq_status[IRQ_JOB_DONE]) fail($sformatf("%s: JOB_DONE raised as well", where));
        if (phase_seen[PHASE_UPDATE]) fail($sformatf("%s: an update pass ran", where));
        if (estimate_known) fail($sformatf("%s: KNOWN still set", where));
        figures = {figures, ";"};
      end
      if (n == 0) small_keep_live();
      else small_expect_live_kept(where, 1'b0);
    end
    finish($sformatf("window %0d to %0d:%s live set kept", SMALL_WINDOW_FIRST,
                     SMALL_WINDOW_FIRST + SMALL_WINDOW_LAGS - 1, figures), 1'b0);
  endtask
