  // fraction sweep, then the true delay on and just past each window edge
  task automatic test_align_sweep();
    int edge_delays[4];
    bit edge_found[4];
    err_e result;
    real error;
    real worst;
    real expected;
    int worst_step;
    int first;
    int found;
    int refused;
    string figures;

    estimate_bring_up(2048, 0, 1, 1'b0, 40.0, 40, 0.0, 0.9, 30.0);
    make_pa_linear();
    set_window(2 * (ACT_LATENCY - 1) + 40 - 8, 16);

    // sweep
    worst = 0.0;
    worst_step = 0;
    for (int k = 0; k < 20; k++) begin
      u_plant.orx.set_frac(0.05 * k);
      identify_to_update(60000, result);
      read_estimate($sformatf("sweep%0d_", k));
      expected = loop_delay(0.0);
      error = delay_error(expected);
      info($sformatf("sweep%0d", k), $sformatf("%.4f %.6f %.6f", u_plant.orx.frac, expected, error));
      if (result != ERR_ABORTED || abort_phase >= 0) begin
        fail($sformatf("fraction %.2f: IDENTIFY ended with code %0d before its update pass",
                       u_plant.orx.frac, result));
        continue;
      end
      if (!estimate_known) fail($sformatf("fraction %.2f: KNOWN clear after the estimate", u_plant.orx.frac));
      if ((error < 0.0 ? -error : error) > FRAC_LIMIT) begin
        fail($sformatf("fraction %.2f: estimate %0d + %.5f, plant %.5f, error %.5f samples",
                       u_plant.orx.frac, estimate_delay, estimate_frac, expected, error));
      end
      if ((error < 0.0 ? -error : error) > (worst < 0.0 ? -worst : worst)) begin
        worst = error;
        worst_step = k;
      end
    end
    figures = $sformatf("fractions 0 to 0.95, worst error %.5f at %.2f (limit %.3f)", worst,
                        0.05 * worst_step, FRAC_LIMIT);

    // window of lags 90 to 105, guard lags 89 and 106
    first = 90;
    set_window(first, 16);
    u_plant.orx.set_frac(0.0);
    edge_delays = '{first, first - 1, first + 15, first + 16};
    edge_found = '{1'b1, 1'b0, 1'b1, 1'b0};
    found = 0;
    refused = 0;
    foreach (edge_delays[n]) begin
      u_plant.orx.delay = edge_delays[n] - 2 * (ACT_LATENCY - 1);
      expected = loop_delay(0.0);
      identify_to_update(60000, result);
      read_estimate($sformatf("edge%0d_", n));
      info($sformatf("edge%0d", n), $sformatf("%0d %0d", edge_delays[n], result));
      if (edge_found[n]) begin
        error = delay_error(expected);
        if (result != ERR_ABORTED || abort_phase >= 0) begin
          fail($sformatf("delay %0d inside the window: IDENTIFY ended with code %0d", edge_delays[n],
                         result));
        end else if (!estimate_known || (error < 0.0 ? -error : error) > FRAC_LIMIT) begin
          fail($sformatf("delay %0d inside the window: KNOWN %0d, estimate %0d + %.5f",
                         edge_delays[n], estimate_known, estimate_delay, estimate_frac));
        end else begin
          found++;
        end
        continue;
      end
      if (result != ERR_OUT_OF_WINDOW) begin
        fail($sformatf("delay %0d outside the window: code %0d, expected ERR_OUT_OF_WINDOW",
                       edge_delays[n], result));
      end
      if (phase_seen[PHASE_UPDATE]) fail($sformatf("delay %0d outside the window: update pass ran", edge_delays[n]));
      if (!last_irq_status[IRQ_JOB_ERROR]) fail($sformatf("delay %0d outside the window: no JOB_ERROR", edge_delays[n]));
      if (!log_has(ERR_OUT_OF_WINDOW, int'(PHASE_ALIGN))) begin
        fail($sformatf("delay %0d outside the window: no ERR_OUT_OF_WINDOW entry in PHASE_ALIGN",
                       edge_delays[n]));
      end
      if (estimate_known) fail($sformatf("delay %0d outside the window: KNOWN still set", edge_delays[n]));
      expect_idle_chain(SEL_BYPASS, $sformatf("edge%0d", n));
      if (result == ERR_OUT_OF_WINDOW && !estimate_known) refused++;
    end
    finish($sformatf("%s; window %0d to %0d: %0d of 2 edge delays found, %0d of 2 outside refused",
                     figures, first, first + 15, found, refused), 1'b0);
  endtask
