  // The ORx runs at 60 dB SNR so that the live NMSE can be held against the
  // closed loop at the PA output.
  localparam int MONITOR_SIGNATURE = 16;

  task automatic dump_signature(input cap_mem_e mem, input string path);
    dump_capture(mem, MONITOR_SIGNATURE, path);
  endtask

  task automatic test_monitor_delay();
    int delays[2] = '{40, 41};
    err_e result;
    real loop_db;
    real live_db;
    int lag;
    string prefix;
    string figures;
    logic [31:0] live_err;
    logic [31:0] live_ref;

    bring_up(2048, 3, 6, 1'b0, 1'b1, 60.0, 40, 1.0);
    tracing = 1'b0;
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    if (result != ERR_NONE) fail($sformatf("IDENTIFY ended with code %0d", result));
    expect_idle_chain(SEL_BANK0, "identify");

    figures = "";
    foreach (delays[n]) begin
      prefix = $sformatf("run%0d_", n);
      u_plant.orx.delay = delays[n];
      write_alignment(chain, 1.0 / j_max);
      info({prefix, "delay"}, $sformatf("%0d", align_delay));
      repeat (256) @(posedge clk);
      measure_closed_loop(4096, loop_db, lag);
      if (lag != 0) fail($sformatf("closed loop best at lag %0d", lag));
      info({prefix, "closed_loop"}, $sformatf("%.3f", loop_db));

      // the bank the live shot went into is the one that changed
      dump_signature(CAP_MEM_OBS0, {prefix, "before_obs0.txt"});
      dump_signature(CAP_MEM_OBS1, {prefix, "before_obs1.txt"});
      clear_hooks();
      start_job(JOB_MONITOR, chain);
      wait_job(50000, 1'b1, result);
      info({prefix, "result"}, $sformatf("%0d", result));
      read_log();
      if (result != ERR_NONE) fail($sformatf("MONITOR with D = %0d ended with code %0d", align_delay, result));
      expect_idle_chain(SEL_BANK0, {prefix, "monitor"});
      read_nmse(prefix);
      reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), live_err);
      reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), live_ref);
      live_db = nmse_db(live_err, live_ref);
      dump_capture(CAP_MEM_REF, samples, {prefix, "ref.txt"});
      dump_capture(CAP_MEM_OBS0, samples, {prefix, "obs0.txt"});
      dump_capture(CAP_MEM_OBS1, samples, {prefix, "obs1.txt"});
      figures = {figures, $sformatf(" D %0d: register %.2f dB, closed loop %.2f dB;", align_delay, live_db,
                                    loop_db)};
    end
    finish({"MONITOR", figures}, 1'b1);
  endtask
