  // register access

  function automatic logic [15:0] chain_reg(int c, logic [7:0] offset);
    return REG_CHAIN_BASE + 16'(c) * REG_CHAIN_STRIDE + 16'(offset);
  endfunction

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    u_apb.write(addr, data, 4'hF, expect_error);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    u_apb.read(addr, data);
  endtask

  function automatic void info(string key, string value);
    if (info_fd != 0) $fwrite(info_fd, "%s %s\n", key, value);
  endfunction

  function automatic void open_files();
    info_fd = $fopen("info.txt", "w");
    trace_fd = $fopen("trace.txt", "w");
    phase_fd = $fopen("phases.txt", "w");
    if (info_fd == 0 || trace_fd == 0 || phase_fd == 0) $fatal(1, "cannot open output files");
    info("test", test_name);
  endfunction

  // signal and plant

  real pa_small_gain;
  real j_min;
  real j_max;
  int samples;
  string signal_name;

  task automatic load_signal(input int length, input bit memory);
    string path;
    string name;
    int fd;
    int flag;
    real gain_value;
    real low;
    real high;
    bit found;
    signal_name = $sformatf("identify_nr_%0d", length);
    samples = length;
    driver[chain].load({case_dir, "/", signal_name, ".hex"});
    driver[chain].source = SOURCE_FILE;
    driver[chain].valid_percent = 100;
    driver[chain].slot_pairs = 64;
    path = {case_dir, "/identify_gains.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    found = 1'b0;
    while ($fscanf(fd, "%s %d %f %f %f", name, flag, gain_value, low, high) == 5) begin
      if (name == signal_name && flag == int'(memory)) begin
        pa_small_gain = gain_value;
        j_min = low;
        j_max = high;
        found = 1'b1;
      end
    end
    $fclose(fd);
    if (!found) $fatal(1, "no gains for %s in %s", signal_name, path);
    info("signal", signal_name);
    info("samples", $sformatf("%0d", samples));
    info("jmax", $sformatf("%.9f", j_max));
  endtask

  task automatic configure_plant(input bit memory, input real snr_db, input int delay,
                                 input real frac, input real gain, input real phase_deg);
    u_plant.orx.delay = delay;
    u_plant.orx.set_frac(frac);
    u_plant.orx.gain = gain;
    u_plant.orx.phase_deg = phase_deg;
    u_plant.orx.snr_db = snr_db;
    u_plant.orx.signal_rms = 0.2 * gain;
    u_plant.orx.seed = 64'd77;
    if (!memory) begin
      foreach (u_plant.pa[c]) begin
        for (int k = 1; k < PA_TAPS; k++) begin
          u_plant.pa[c].in_re[k] = 0.0;
          u_plant.pa[c].in_im[k] = 0.0;
          u_plant.pa[c].out_re[k] = 0.0;
          u_plant.pa[c].out_im[k] = 0.0;
        end
      end
    end
    info("pa_memory", $sformatf("%0d", memory));
    info("orx_snr_db", $sformatf("%.3f", snr_db));
  endtask

  // Alignment written from the plant. The playback index is taken at the
  // actuator input stage, one clock after the chain port, so the loop delay
  // is one clock short of the forward latency plus the ORx delay.
  int align_delay;
  real align_frac;
  real gain_re;
  real gain_im;

  task automatic write_alignment(input int c, input real step);
    real angle;
    int code_re;
    int code_im;
    int offset;
    if (!$value$plusargs("DELAY_OFFSET=%d", offset)) offset = 0;
    align_delay = 2 * (ACT_LATENCY - 1) + u_plant.orx.delay + offset;
    align_frac = u_plant.orx.frac;
    angle = -u_plant.orx.phase_deg * PI / 180.0;
    gain_re = $cos(angle) / u_plant.orx.gain;
    gain_im = $sin(angle) / u_plant.orx.gain;
    code_re = int'($floor(gain_re * GAIN_ONE + 0.5));
    code_im = int'($floor(gain_im * GAIN_ONE + 0.5));
    reg_write(chain_reg(c, CH_ALIGN_DELAY), 32'h8000_0000 | 32'(align_delay));
    reg_write(chain_reg(c, CH_ALIGN_FRAC), 32'(int'($floor(align_frac * 65536.0 + 0.5))));
    reg_write(chain_reg(c, CH_ALIGN_GAIN_I), 32'(code_re) & 32'h00FF_FFFF);
    reg_write(chain_reg(c, CH_ALIGN_GAIN_Q), 32'(code_im) & 32'h00FF_FFFF);
    write_step(c, step);
    info("delay", $sformatf("%0d", align_delay));
    info("frac", $sformatf("%.9f", align_frac));
    info("c_re", $sformatf("%.12f", real'(code_re) / GAIN_ONE));
    info("c_im", $sformatf("%.12f", real'(code_im) / GAIN_ONE));
  endtask

  task automatic write_step(input int c, input real step);
    reg_write(chain_reg(c, CH_ALIGN_STEP), 32'(int'($floor(step * STEP_ONE + 0.5))));
    info("gamma", $sformatf("%.9f", step));
  endtask

  // GMP basis: four memory branches up to |x|^4, eight lagging branches
  function automatic int branch_delay(int k);
    return k % 4;
  endfunction

  function automatic int branch_lag(int k);
    return k / 4;
  endfunction

  function automatic logic [7:0] coeff_word(int j);
    int branch;
    int power;
    if (j < 12) begin
      branch = j / 3;
      power = j % 3;
    end else if (j < 28) begin
      branch = 4 + (j - 12) / 2;
      power = 1 + (j - 12) % 2;
    end else begin
      return 8'h00;
    end
    return {1'b1, 3'(power), 4'(branch)};
  endfunction

  task automatic write_datapath(input int c);
    for (int k = 0; k < BRANCHES; k++) begin
      reg_write(chain_reg(c, CH_BRANCH_CFG + 8'(4 * k)), {20'h0, 4'(branch_lag(k)), 4'h0,
                                                           4'(branch_delay(k))});
    end
    for (int w = 0; w < COEFFS / 4; w++) begin
      reg_write(chain_reg(c, CH_COEFF_MAP) + 16'(4 * w), {coeff_word(4 * w + 3), coeff_word(4 * w + 2),
                                                          coeff_word(4 * w + 1), coeff_word(4 * w)});
    end
  endtask

  task automatic set_ilc(input int iterations, input bit gain_law, input int log2_l,
                         input int log2_n, input real beta);
    // alignment is programmed from the plant, so the estimate is bypassed
    reg_write(REG_ILC_CTRL, 32'(iterations) | (32'(gain_law) << 4) | (32'd1 << 6) |
              (32'(log2_l) << 8) | (32'(log2_n) << 12));
    reg_write(REG_ILC_STEP, 32'(int'($floor(beta * STEP_ONE + 0.5))));
    reg_write(REG_ILC_INIT_GAIN, 32'(int'($floor(STEP_ONE / pa_small_gain + 0.5))));
    info("iterations", $sformatf("%0d", iterations));
    info("gain_law", $sformatf("%0d", gain_law));
    info("log2_l", $sformatf("%0d", log2_l));
    info("log2_n", $sformatf("%0d", log2_n));
    info("beta", $sformatf("%.9f", beta));
  endtask

  // the common start of every test: plant, chain traffic and registers
  task automatic bring_up(input int length, input int log2_l, input int iterations,
                          input bit gain_law, input bit memory, input real snr_db,
                          input int delay, input real step_jmax);
    logic [31:0] coherence;
    chain = 0;
    open_files();
    configure_plant(memory, snr_db, delay, 0.3, 0.9, 30.0);
    load_signal(length, memory);
    tracing = 1'b1;
    repeat (200) @(posedge clk);
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_datapath(chain);
    write_alignment(chain, step_jmax / j_max);
    set_ilc(iterations, gain_law, log2_l, $clog2(length), 0.75);
    reg_write(REG_CAP_SETTLE, 32'd256);
    reg_write(REG_SOLVER_LOADING, SOLVER_LOADING);

    // diagnosis only: a coherence above 1.0 keeps the slip check from deciding
    if ($value$plusargs("CAP_SLIP_COHERENCE=%h", coherence)) reg_write(REG_CAP_SLIP_COHERENCE, coherence);
  endtask

  // Tests whose subject is not the fit accept a larger coefficient norm, so
  // that a poor fit still reaches the trial.
  task automatic relax_norm_limit();
    reg_write(REG_SOLVER_NORM_LIMIT, 32'h4480_0000);
    info("norm_limit", "1024");
  endtask

  // rejection counts of the last capture, one byte per reason
  task automatic expect_rejects(input int overrange, input int gap, input int blanking, input int slip,
                                input string where);
    logic [31:0] word;
    reg_read(REG_CAP_REJECTS, word);
    info({where, "_rejects"}, $sformatf("%0d %0d %0d %0d", word[7:0], word[15:8], word[23:16], word[31:24]));
    if (word != {8'(slip), 8'(blanking), 8'(gap), 8'(overrange)}) begin
      fail($sformatf("%s: CAP_REJECTS overrange %0d, gap %0d, blanking %0d, slip %0d, expected %0d %0d %0d %0d",
                     where, word[7:0], word[15:8], word[23:16], word[31:24], overrange, gap, blanking, slip));
    end
  endtask

  // jobs

  int phase_now;
  int iteration_now;
  bit phase_seen[16];
  longint unsigned job_start_cycle;
  longint unsigned job_end_cycle;
  logic [31:0] last_job_status;
  logic [31:0] last_job_clocks;
  logic [31:0] last_irq_status;

  // actions taken from the status poll of wait_job
  int abort_phase;
  longint unsigned abort_cycle;
  int busy_phase;
  bit busy_sent;

`ifdef OZK_TB_SMALL
  // distinct JOB_STATUS phases read while the bin fitter ran, in order
  string fit_phases;
  int fit_phase_last;
`endif
  bit lut_pending;
  string lut_path;
  bit lut_read_in_verify;
  bit window_reads;
  int window_count;
  int ref0_pending;
  pair_t ref0_pair;
  bit ref0_valid;
  bit rejects_watch;
  int rejects_phase;
  logic [31:0] rejects_seen;

  task automatic clear_hooks();
    abort_phase = -1;
    busy_phase = -1;
    busy_sent = 1'b0;
    lut_pending = 1'b0;
    lut_read_in_verify = 1'b0;
    window_reads = 1'b0;
    window_count = 0;
    ref0_pending = 0;
    ref0_valid = 1'b0;
    rejects_watch = 1'b0;
    rejects_phase = -1;
    rejects_seen = '0;
    foreach (phase_seen[p]) phase_seen[p] = 1'b0;
`ifdef OZK_TB_SMALL
    fit_phases = "";
    fit_phase_last = -1;
`endif
  endtask

  task automatic start_job(input job_e job, input int c, input bit use_ref = 1'b0,
                           input bit slot_start = 1'b0);
    reg_write(REG_JOB_CMD, (32'(slot_start) << 9) | (32'(use_ref) << 8) | (32'(c) << 4) | 32'(job));
    job_start_cycle = u_apb.last_done;
    phase_now = -1;
    iteration_now = 0;
    if (phase_fd != 0) $fwrite(phase_fd, "start %0d %0d\n", job_start_cycle, job);
  endtask

  task automatic read_sample(input cap_mem_e mem, input int index, output int value_i,
                             output int value_q);
    logic [31:0] word;
    reg_write(REG_CAP_WINDOW_PAGE, {23'h0, 1'(index >> 12), 5'h0, 3'(mem)});
    reg_read(WIN_CAP_BASE + 16'((index % 4096) * 8), word);
    value_i = int'($signed(word));
    reg_read(WIN_CAP_BASE + 16'((index % 4096) * 8 + 4), word);
    value_q = int'($signed(word));
  endtask

  task automatic poll_status();
    logic [31:0] status;
    int phase;
    int iteration;
`ifdef OZK_TB_SMALL
    bit fitting;
    fitting = u_dut.u_dpd.g_bin_fit.u_bin_fit.o_busy;
`endif
    reg_read(REG_JOB_STATUS, status);
    phase = int'(status[15:12]);
    iteration = int'(status[27:24]);
`ifdef OZK_TB_SMALL
    // busy before and after the read means busy in its setup clock
    if (fitting && u_dut.u_dpd.g_bin_fit.u_bin_fit.o_busy && phase != fit_phase_last) begin
      fit_phases = fit_phases == "" ? $sformatf("%0d", phase) : $sformatf("%s,%0d", fit_phases, phase);
      fit_phase_last = phase;
    end
`endif
    if (phase != phase_now || iteration != iteration_now) begin
      phase_now = phase;
      iteration_now = iteration;
      phase_seen[phase] = 1'b1;
      if (phase_fd != 0) $fwrite(phase_fd, "phase %0d %0d %0d\n", cycle, phase, iteration);
    end
  endtask

  task automatic run_hooks();
    logic [31:0] rejects;
    int value_i;
    int value_q;
    int next_i;
    int next_q;
    if (abort_phase >= 0 && phase_now == abort_phase) begin
      reg_write(REG_JOB_CMD, 32'(JOB_ABORT));
      abort_cycle = u_apb.last_done;
      if (phase_fd != 0) $fwrite(phase_fd, "abort %0d %0d\n", abort_cycle, phase_now);
      abort_phase = -1;
    end
    if (busy_phase >= 0 && phase_now == busy_phase) begin
      reg_write(REG_JOB_CMD, (32'(chain) << 4) | 32'(JOB_MONITOR), 1'b1);
      busy_sent = 1'b1;
      busy_phase = -1;
    end
    if (lut_pending && phase_now == PHASE_VERIFY) begin
      dump_lut(chain, lut_path);
      poll_status();
      lut_read_in_verify = phase_now == PHASE_VERIFY;
      lut_pending = 1'b0;
    end
    if (ref0_pending != 0 && phase_now >= PHASE_SETTLE && phase_now != PHASE_IDLE) begin
      read_sample(CAP_MEM_REF, 0, value_i, value_q);
      read_sample(CAP_MEM_REF, 1, next_i, next_q);
      ref0_pair = {16'(next_i), 16'(next_q), 16'(value_i), 16'(value_q)};
      ref0_valid = 1'b1;
      ref0_pending = 0;
    end
    if (window_reads) begin
      read_sample(CAP_MEM_REF, window_count % samples, value_i, value_q);
      window_count++;
    end

    // A count stays readable until the next capture starts, which is always
    // more than one poll later, so the largest count of every reason is seen.
    // Reads wait 16 clocks into the job so that the counts of the previous
    // job are cleared by its first capture start. A job whose first capture
    // starts later (IDENTIFY with USE_REF) waits for rejects_phase instead.
    if (rejects_watch && cycle >= job_start_cycle + 16 && (rejects_phase < 0 || phase_seen[rejects_phase])) begin
      reg_read(REG_CAP_REJECTS, rejects);
      for (int reason = 0; reason < 4; reason++) begin
        if (rejects[8*reason+:8] > rejects_seen[8*reason+:8]) rejects_seen[8*reason+:8] = rejects[8*reason+:8];
      end
    end
  endtask

  // Waits for the job interrupt. With poll set the status is read back to
  // back and the hooks run between reads.
  task automatic wait_job(input longint unsigned limit, input bit poll, output err_e result);
    longint unsigned deadline;
    deadline = cycle + limit;
    forever begin
      if (irq) break;
      if (cycle >= deadline) begin
        fail($sformatf("job %0d not finished within %0d clocks, phase %0d iteration %0d",
                       last_job_status[6:4], limit, phase_now, iteration_now));
        result = ERR_NONE;
        job_end_cycle = cycle;
        return;
      end
      if (poll) begin
        poll_status();
        run_hooks();
      end else begin
        @(posedge clk);
      end
    end
    job_end_cycle = cycle;
    reg_read(REG_IRQ_STATUS, last_irq_status);
    reg_read(REG_JOB_STATUS, last_job_status);
    reg_read(REG_JOB_CLOCKS, last_job_clocks);
    reg_write(REG_IRQ_STATUS, 32'hF);
    result = err_e'(last_job_status[20:16]);
    if (last_job_status[0]) fail("JOB_STATUS.BUSY still set after the job interrupt");
    if (phase_fd != 0) begin
      $fwrite(phase_fd, "end %0d %0d %0d %0d\n", job_end_cycle, last_irq_status[1:0], result,
              last_job_clocks);
    end
  endtask

  // update pass length per iteration; a rerun doubles it
  int update_clocks[16];

  task automatic count_update_reruns(input int iterations, output int reruns, output int first_rerun);
    int fd;
    string line;
    longint unsigned at;
    int phase;
    int iteration;
    longint unsigned update_start;
    int update_iteration;
    int limit;
    foreach (update_clocks[k]) update_clocks[k] = 0;
    reruns = 0;
    first_rerun = 0;
    limit = 3 * samples / 4 + 100;
    $fflush(phase_fd);
    fd = $fopen("phases.txt", "r");
    update_iteration = -1;
    update_start = 0;
    while (!$feof(fd)) begin
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "phase %d %d %d", at, phase, iteration) != 3) continue;
      if (at < job_start_cycle) continue;
      if (update_iteration >= 0) update_clocks[update_iteration] += int'(at - update_start);
      update_iteration = phase == PHASE_UPDATE ? iteration : -1;
      update_start = at;
    end
    $fclose(fd);
    for (int k = 1; k <= iterations; k++) begin
      if (update_clocks[k] > limit) begin
        reruns++;
        if (first_rerun == 0) first_rerun = k;
      end
    end
  endtask

  // model's detections per step, from a file of step_bound_cases.py
  typedef struct {
    real factor;
    int reruns;
    int first;
    bit aborted;
  } detection_t;

  task automatic read_detections(input string name, output detection_t rows[$]);
    string path;
    string line;
    int fd;
    detection_t row;
    int aborted;
    rows.delete();
    path = {case_dir, "/", name};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%f %d %d %d", row.factor, row.reruns, row.first, aborted) != 4) begin
        $fatal(1, "bad line in %s: %s", path, line);
      end
      row.aborted = aborted != 0;
      rows.push_back(row);
    end
    $fclose(fd);
    if (rows.size() == 0) $fatal(1, "no steps in %s", path);
  endtask

  // Step bound of the linear law on the register words, left out for a zero Jmax
  function automatic bit step_over_bound(longint unsigned step, longint unsigned jmax,
                                         longint unsigned init_gain);
    return jmax != 0 && step * jmax > (init_gain << 13);
  endfunction

  // The model rows hold the error check alone, which is all the engine runs
  // while the step is within the bound of CH_LOOP_GAIN.JMAX. A step over it
  // is halved in iteration 1 and aborted there if the half is still over.
  // known is cleared when the bound halves a step that the rows do not cover.
  task automatic bound_expectation(input detection_t row, output detection_t expected, output bit known);
    logic [31:0] loop_gain;
    logic [31:0] step;
    logic [31:0] init_gain;
    reg_read(chain_reg(chain, CH_LOOP_GAIN), loop_gain);
    reg_read(chain_reg(chain, CH_ALIGN_STEP), step);
    reg_read(REG_ILC_INIT_GAIN, init_gain);
    expected = row;
    known = 1'b1;
    if (step_over_bound(step[15:0], loop_gain[31:16], init_gain[15:0])) begin
      expected.reruns = 1;
      expected.first = 1;
      expected.aborted = step_over_bound(step[15:0] >> 1, loop_gain[31:16], init_gain[15:0]);
      known = expected.aborted;
    end
    info("step_bound", $sformatf("%.1f %0d %0d %0d %0d %0d %0d %0d", row.factor, step[15:0], loop_gain[31:16],
                                 init_gain[15:0], expected.reruns, expected.first, expected.aborted, known));
  endtask

  // error log, oldest first
  typedef struct {
    err_e code;
    int chain;
    int phase;
  } log_t;
  log_t log_entries[$];

  task automatic read_log();
    logic [31:0] word;
    log_entries.delete();
    for (int n = 0; n < 18; n++) begin
      reg_read(REG_LOG_DATA, word);
      if (!word[31]) break;
      log_entries.push_back('{code: err_e'(word[4:0]), chain: int'(word[9:8]), phase: int'(word[15:12])});
      info("log", $sformatf("%0d %0d %0d", word[4:0], word[9:8], word[15:12]));
    end
  endtask

  function automatic bit log_has(err_e code, int phase = -1);
    foreach (log_entries[n]) begin
      if (log_entries[n].code == code && log_entries[n].chain == chain &&
          (phase < 0 || log_entries[n].phase == phase)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // one error interrupt, no done, one log entry with the code and phase
  task automatic expect_job_error(input err_e result, input err_e code, input phase_e phase,
                                  input string where);
    int count;
    if (result != code) fail($sformatf("%s: job ended with code %0d, expected %0d", where, result, code));
    if (!last_irq_status[IRQ_JOB_ERROR]) fail($sformatf("%s: no JOB_ERROR interrupt", where));
    if (last_irq_status[IRQ_JOB_DONE]) fail($sformatf("%s: JOB_DONE raised as well", where));
    read_log();
    count = 0;
    foreach (log_entries[n]) if (log_entries[n].code == code) count++;
    if (count != 1) fail($sformatf("%s: %0d log entries with code %0d, expected one", where, count, code));
    if (!log_has(code, phase)) fail($sformatf("%s: no log entry with code %0d in phase %0d", where, code, phase));
  endtask

  // memory windows

  task automatic dump_capture(input cap_mem_e mem, input int count, input string path);
    int fd;
    int value_i;
    int value_q;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int n = 0; n < count; n++) begin
      read_sample(mem, n, value_i, value_q);
      $fwrite(fd, "%0d %0d %0d\n", n, value_i, value_q);
    end
    $fclose(fd);
  endtask

  // whole memory with the page set once, for runs that read it often
  task automatic read_memory(input cap_mem_e mem, input int count, output int value_i[],
                             output int value_q[]);
    logic [31:0] word;
    value_i = new[count];
    value_q = new[count];
    reg_write(REG_CAP_WINDOW_PAGE, 32'(mem));
    for (int n = 0; n < count; n++) begin
      reg_read(WIN_CAP_BASE + 16'(n * 8), word);
      value_i[n] = int'($signed(word));
      reg_read(WIN_CAP_BASE + 16'(n * 8 + 4), word);
      value_q[n] = int'($signed(word));
    end
  endtask

  task automatic dump_lut(input int c, input string path);
    int fd;
    logic [31:0] word;
    lut_value_t value_i;
    lut_value_t value_q;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int k = 0; k < BRANCHES; k++) begin
      for (int node = 0; node < LUT_NODES; node++) begin
        reg_read(WIN_LUT_BASE + 16'(c * 'h1000 + k * 'h100 + node * 4), word);
        value_i = word[31:16];
        value_q = word[15:0];
        $fwrite(fd, "%0d %0d %0d %0d\n", k, node, value_i, value_q);
      end
    end
    $fclose(fd);
  endtask

  task automatic read_theta(input int c, input int bank, output logic [31:0] words[64]);
    for (int n = 0; n < 64; n++) begin
      reg_read(WIN_THETA_BASE + 16'(c * 'h200 + bank * 'h100 + n * 4), words[n]);
    end
  endtask

  task automatic dump_theta(input int c, input int bank, input string path);
    int fd;
    logic [31:0] words[64];
    read_theta(c, bank, words);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int j = 0; j < COEFFS; j++) $fwrite(fd, "%0d %h %h\n", j, words[2*j], words[2*j+1]);
    $fclose(fd);
  endtask

  task automatic read_nmse(input string prefix);
    logic [31:0] live_err;
    logic [31:0] live_ref;
    logic [31:0] cand_err;
    logic [31:0] cand_ref;
    reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), live_err);
    reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), live_ref);
    reg_read(chain_reg(chain, CH_NMSE_CAND_ERR), cand_err);
    reg_read(chain_reg(chain, CH_NMSE_CAND_REF), cand_ref);
    info({prefix, "nmse_live"}, $sformatf("%h %h", live_err, live_ref));
    info({prefix, "nmse_cand"}, $sformatf("%h %h", cand_err, cand_ref));
  endtask

  function automatic real fp32_value(logic [31:0] word);
    real value;
    int exponent;
    if (word[30:23] == 8'd0) return 0.0;
    exponent = int'(word[30:23]) - 127;
    value = 1.0 + real'(word[22:0]) / 8388608.0;
    if (exponent >= 0) value = value * real'(longint'(1) << exponent);
    else for (int n = 0; n < -exponent; n++) value = value / 2.0;
    return word[31] ? -value : value;
  endfunction

  function automatic real nmse_db(logic [31:0] err, logic [31:0] ref_norm);
    if (fp32_value(ref_norm) <= 0.0 || fp32_value(err) <= 0.0) return 999.0;
    return 10.0 * $log10(fp32_value(err) / fp32_value(ref_norm));
  endfunction

  task automatic chain_status(output logic [31:0] status);
    reg_read(chain_reg(chain, CH_STATUS), status);
  endtask

  // polls until both selections show live with nothing armed, draining or held
  task automatic settle_chain(input sel_e live, input int limit, input string where);
    logic [31:0] status;
    int waited;
    waited = 0;
    forever begin
      chain_status(status);
      if (sel_e'(status[1:0]) == live && sel_e'(status[3:2]) == live && !status[15] && !status[16] &&
          !status[19] && status[13:12] == TRIAL_IDLE)
        break;
      if (waited >= limit) begin
        fail($sformatf("%s: not settled on selection %0d, CH_STATUS %h", where, live, status));
        break;
      end
      repeat (16) @(posedge clk);
      waited += 16;
    end
  endtask

  // status after a job: traffic, no trial, no job owning the chain
  task automatic expect_idle_chain(input sel_e live, input string where);
    logic [31:0] status;
    chain_status(status);
    info({where, "_status"}, $sformatf("%h", status));
    if (sel_e'(status[1:0]) != live) begin
      fail($sformatf("%s: CH_STATUS.LIVE %0d, expected %0d", where, status[1:0], live));
    end
    if (status[13:12] != TRIAL_IDLE) fail($sformatf("%s: trial state %0d", where, status[13:12]));
    if (status[21]) fail($sformatf("%s: a job still owns the chain", where));
  endtask

  // logs every clock from now until the given number of clocks have passed
  task automatic run_traffic(input int clocks, input string key);
    info({key, "_first"}, $sformatf("%0d", cycle));
    repeat (clocks) @(posedge clk);
    info({key, "_last"}, $sformatf("%0d", cycle));
  endtask

  // DAC output of one traffic period, to show that the live set did not move
  pair_t period_reference[];

  task automatic record_period(input int pairs);
    period_reference = new[pairs];
    for (int n = 0; n < pairs; n++) begin
      @(negedge clk);
      period_reference[cycle%pairs] = dac_pair[chain];
    end
  endtask

  task automatic compare_period(input string where, output int mismatches);
    int pairs;
    pairs = period_reference.size();
    mismatches = 0;
    for (int n = 0; n < pairs; n++) begin
      @(negedge clk);
      if (dac_pair[chain] != period_reference[cycle%pairs]) mismatches++;
    end
    if (mismatches != 0) fail($sformatf("%s: %0d of %0d traffic pairs changed", where, mismatches, pairs));
  endtask
