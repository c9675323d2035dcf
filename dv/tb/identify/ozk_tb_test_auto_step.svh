  // Automatic step from the register at 0 and at 3/Jmax. Each job is aborted
  // after its one update pass, because an abort while the step is divided
  // drops the division. The first capture is still in OBS then.
  task automatic test_auto_step();
    real programmed[2];
    err_e result;
    logic [31:0] control;
    string prefix;
    string figures;
    logic [31:0] loop_gain;
    logic [31:0] init_gain;
    int step;
    bit bounded;

    estimate_bring_up(2048, 2, 1, 1'b1, 40.0, 43, 0.37, 0.83, -47.0);
    set_estimate(1, 2, 11, 1'b1);
    reg_read(REG_ILC_CTRL, control);
    if (!control[5]) fail($sformatf("ILC_CTRL reads %h, AUTO_STEP not set", control));
    reg_read(REG_ILC_INIT_GAIN, init_gain);
    info("init_gain", $sformatf("%0d", init_gain[15:0]));
    programmed = '{0.0, 3.0 / j_max};
    figures = "";
    foreach (programmed[n]) begin
      prefix = $sformatf("run%0d_", n);
      write_step(chain, programmed[n]);
      info({prefix, "programmed"}, $sformatf("%.9f", programmed[n]));
      identify_past(PHASE_UPDATE, 100000, result);
      info({prefix, "result"}, $sformatf("%0d", result));
      read_estimate(prefix);
      if (result != ERR_ABORTED || abort_phase >= 0) begin
        fail($sformatf("step %.3f: IDENTIFY ended with code %0d before the abort",
                       programmed[n], result));
      end
      if (!estimate_known) fail($sformatf("step %.3f: KNOWN clear after the estimate", programmed[n]));
      dump_window(CAP_MEM_REF, samples, {prefix, "ref.txt"});
      dump_window(CAP_MEM_OBS0, samples, {prefix, "obs0.txt"});
      dump_window(CAP_MEM_OBS1, samples, {prefix, "obs1.txt"});
      figures = {figures, $sformatf(" register %.4f, CH_ALIGN_STEP %.4f;", programmed[n], estimate_step)};
    end

    // the same job run to its end, for the register it leaves
    write_step(chain, programmed[1]);
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(200000, 1'b1, result);
    read_log();
    read_estimate("complete_");
    info("complete_result", $sformatf("%0d", result));

    // K = 1 runs no error check, so only the step bound on the automatic step can end the job
    reg_read(chain_reg(chain, CH_LOOP_GAIN), loop_gain);
    reg_read(REG_ILC_INIT_GAIN, init_gain);
    step = int'($floor(estimate_step * STEP_ONE + 0.5));
    bounded = step_over_bound(step >> 1, loop_gain[31:16], init_gain[15:0]);
    info("complete_bound", $sformatf("%0d %0d %0d %0d", step, loop_gain[31:16], init_gain[15:0], bounded));
    if (bounded != (result == ERR_DIVERGED) || bounded != log_has(ERR_DIVERGED)) begin
      fail($sformatf("complete job: code %0d with step 0x%04h, Jmax 0x%04h and init gain 0x%04h", result, step,
                     loop_gain[31:16], init_gain[15:0]));
    end
    figures = {figures, $sformatf(" complete job code %0d leaves CH_ALIGN_STEP %.4f", result, estimate_step)};
    finish({"automatic step:", figures}, 1'b1);
  endtask
