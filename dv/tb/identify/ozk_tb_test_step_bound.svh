  // linear-law steps just inside and just outside 2/Jmax, against the model's detections
  task automatic test_step_bound();
    detection_t steps[$];
    detection_t expected;
    bit known;
    err_e result;
    int reruns;
    int first_rerun;
    real nmse;
    logic [31:0] cand_err;
    logic [31:0] cand_ref;
    string figures;

    read_detections("step_bound.txt", steps);
    bring_up(2048, 2, 5, 1'b0, 1'b0, 60.0, 40, 1.9);
    foreach (u_plant.pa[c]) u_plant.pa[c].gain = DIVERGE_PA_GAIN;
    pa_small_gain = pa_small_gain * DIVERGE_PA_GAIN;
    j_max = j_max * DIVERGE_PA_GAIN;
    reg_write(REG_ILC_INIT_GAIN, 32'(int'($floor(STEP_ONE / pa_small_gain + 0.5))));
    info("jmax_scaled", $sformatf("%.9f", j_max));
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    relax_norm_limit();
    tracing = 1'b0;
    figures = "";
    foreach (steps[n]) begin
      write_step(chain, steps[n].factor / j_max);
      bound_expectation(steps[n], expected, known);
      if (!known) fail($sformatf("%.1f/Jmax: CH_LOOP_GAIN halves the step, which step_bound.txt does not cover",
                                 steps[n].factor));
      steps[n] = expected;
      read_log();
      clear_hooks();
      start_job(JOB_IDENTIFY, chain);
      wait_job(300000, 1'b1, result);
      count_update_reruns(5, reruns, first_rerun);
      read_log();
      reg_read(chain_reg(chain, CH_NMSE_CAND_ERR), cand_err);
      reg_read(chain_reg(chain, CH_NMSE_CAND_REF), cand_ref);
      nmse = nmse_db(cand_err, cand_ref);
      info("bound", $sformatf("%.1f %0d %0d %0d %.2f", steps[n].factor, result, reruns, first_rerun, nmse));
      figures = {figures, $sformatf(" %.1f/Jmax: code %0d, %0d reruns (iteration %0d), candidate NMSE %.1f dB;",
                                    steps[n].factor, result, reruns, first_rerun, nmse)};
      if (steps[n].aborted) fail($sformatf("%.1f/Jmax: the model aborts, not a step-bound case", steps[n].factor));
      if (result != ERR_NONE && result != ERR_NOT_BETTER) begin
        fail($sformatf("%.1f/Jmax: IDENTIFY ended with code %0d", steps[n].factor, result));
      end
      if (log_has(ERR_DIVERGED)) fail($sformatf("%.1f/Jmax: divergence logged", steps[n].factor));
      if (reruns != steps[n].reruns || first_rerun != steps[n].first) begin
        fail($sformatf("%.1f/Jmax: %0d update reruns first in iteration %0d, model %0d in iteration %0d",
                       steps[n].factor, reruns, first_rerun, steps[n].reruns, steps[n].first));
      end
    end
    finish(figures, 1'b0);
  endtask
