  // A step just above 2/Jmax on a mildly compressing PA. The error of such a
  // loop grows by up to a decibel an iteration, which an error check with a
  // large rho never sees within K = 6.

  localparam int SLOW_ITERATIONS = 6;
  localparam int SLOW_LOG2_L = 2;
  localparam real SLOW_SNR_DB = 60.0;
  localparam real SLOW_ORX_GAIN = 0.9;

  // memoryless PA of the Small-cell case, a1 and a2 of the memory polynomial
  localparam real SLOW_POLY_RE[4] = '{-0.18, 0.04, 0.0, 0.0};
  localparam real SLOW_POLY_IM[4] = '{0.07, -0.02, 0.0, 0.0};

  task automatic load_slow_signal(input string signal, output real rms);
    string path;
    string name;
    int fd;
    real peak;
    real low;
    real high;
    path = {case_dir, "/diverge_tones.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(fd, "%s %f %f %f %f", name, rms, peak, low, high) != 5 || name != signal) begin
      $fatal(1, "no line for %s in %s", signal, path);
    end
    $fclose(fd);
    signal_name = signal;
    samples = 1024;
    driver[chain].load({case_dir, "/", signal, ".hex"});
    driver[chain].source = SOURCE_FILE;
    driver[chain].valid_percent = 100;
    driver[chain].slot_pairs = 64;
    info("signal", signal_name);
    info("samples", $sformatf("%0d", samples));
    info("signal_rms", $sformatf("%.9f", rms));
  endtask

  // Small-cell: tones into the polynomial PA at a loop delay of 83.11.
  // Macro: the 1,024-sample NR signal into the PA with memory.
  task automatic test_diverge_slow(input real step_jmax);
    err_e result;
    logic [31:0] word;
    logic [31:0] init_gain;
    logic [31:0] rho;
    int jmin;
    int jmax;
    int step;
    int reruns;
    int first_rerun;
    real rms;

    chain = 0;
    open_files();
`ifdef OZK_TB_SMALL
    configure_plant(1'b0, SLOW_SNR_DB, 83 - 2 * (ACT_LATENCY - 1), 0.11, SLOW_ORX_GAIN, 30.0);
    u_plant.pa[chain].set_polynomial(SLOW_POLY_RE, SLOW_POLY_IM);
    load_slow_signal("diverge_tones_1024", rms);
    u_plant.orx.signal_rms = rms * SLOW_ORX_GAIN;
`else
    configure_plant(1'b1, SLOW_SNR_DB, 40, 0.3, SLOW_ORX_GAIN, 30.0);
    load_signal(1024, 1'b1);
`endif
    tracing = 1'b0;
    repeat (200) @(posedge clk);
    reg_write(REG_IRQ_ENABLE, 32'h3);
`ifndef OZK_TB_SMALL
    write_datapath(chain);
    reg_write(REG_SOLVER_LOADING, SOLVER_LOADING);
    relax_norm_limit();
`endif

    // loop gain measured by an identification that estimates the alignment
    reg_write(REG_ILC_CTRL, 32'd1 | (32'(SLOW_LOG2_L) << 8) | (32'($clog2(samples)) << 12));
    run_traffic(samples, "bypass");
    read_log();
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(400000, 1'b1, result);
    info("measure_result", $sformatf("%0d", result));
    if (result != ERR_NONE && result != ERR_NOT_BETTER) fail($sformatf("measuring IDENTIFY ended with code %0d", result));
    reg_read(chain_reg(chain, CH_ALIGN_DELAY), word);
    info("align_delay", $sformatf("%0d %0d", word[31], word[9:0]));
    if (!word[31]) fail("CH_ALIGN_DELAY.KNOWN clear after the measuring IDENTIFY");
    reg_read(chain_reg(chain, CH_ALIGN_FRAC), word);
    info("align_frac", $sformatf("%.6f", real'(word[15:0]) / 65536.0));
    reg_read(chain_reg(chain, CH_LOOP_GAIN), word);
    jmin = int'(word[15:0]);
    jmax = int'(word[31:16]);
    info("loop_gain", $sformatf("%0d %0d", jmin, jmax));
    if (jmax == 0) begin
      fail("CH_LOOP_GAIN.JMAX reads zero after the measuring IDENTIFY");
      jmax = 4096;
    end
    reg_write(chain_reg(chain, CH_CTRL), 32'h0);

    // the step in Q3.13 from the Q4.12 Jmax, rounded to nearest
    step = int'($floor(step_jmax * 8192.0 * 4096.0 / real'(jmax) + 0.5));
    reg_write(chain_reg(chain, CH_ALIGN_STEP), 32'(step));
    reg_write(REG_ILC_CTRL, 32'(SLOW_ITERATIONS) | (32'd1 << 6) | (32'(SLOW_LOG2_L) << 8) |
              (32'($clog2(samples)) << 12));
    reg_read(REG_ILC_INIT_GAIN, init_gain);
    reg_read(REG_ILC_RHO, rho);
    info("step", $sformatf("%0d", step));
    info("init_gain", $sformatf("%0d", init_gain[15:0]));
    info("rho", $sformatf("%0d", rho[15:0]));
    info("iterations", $sformatf("%0d", SLOW_ITERATIONS));

    run_traffic(samples, "bypass2");
    read_log();
    clear_hooks();
    tracing = 1'b1;
    start_job(JOB_IDENTIFY, chain);
    wait_job(400000, 1'b1, result);
    tracing = 1'b0;
    count_update_reruns(SLOW_ITERATIONS, reruns, first_rerun);
    read_log();
    info("result", $sformatf("%0d", result));
    info("reruns", $sformatf("%0d %0d", reruns, first_rerun));
    info("diverged_logged", $sformatf("%0d", log_has(ERR_DIVERGED)));
    info("job_start", $sformatf("%0d", job_start_cycle));
    info("job_end", $sformatf("%0d", job_end_cycle));
    if (result == ERR_DIVERGED && !log_has(ERR_DIVERGED)) fail("ERR_DIVERGED result without its log entry");
    finish($sformatf("Jmax 0x%04h, step 0x%04h, code %0d, %0d update reruns (iteration %0d)", jmax, step,
                     result, reruns, first_rerun), 1'b1);
  endtask
