module ozk_tb_seq
  import ozk_pkg::*;
#(
    parameter bit SMALL = 1'b0
);

  localparam int CHAINS = 2;
  localparam int BRANCHES = SMALL ? SMALL_BRANCHES : MACRO_BRANCHES;
  localparam int ORX_WIDTH = SMALL ? SMALL_ORX_WIDTH : MACRO_ORX_WIDTH;
  localparam int CHAIN = 0;

  // plant: DAC output of the observed chain, compressed, delayed and quantized
  // The loop delay counts from the actuator input stage, one clock after the
  // port, to the ORx port, one clock after the plant's delay line.
  localparam int PLANT_CLOCKS = 5;
  localparam int LOOP_DELAY = 2 * (ACT_LATENCY + PLANT_CLOCKS);
  localparam real COMPRESSION = 0.2;
  localparam real ORX_SCALE = real'(1 << (ORX_WIDTH - 1));

  // traffic: tones inside the Farrow band, about -12 dBFS
  localparam int TONES = 8;
  localparam real TONE_AMPLITUDE = 0.085;
  localparam int SLOT_PAIRS = 2048;

  // job parameters of the smoke run
  localparam int ITERATIONS = 2;
  localparam int LOG2_L = 0;
  localparam int LOG2_N = 10;

  // The ILC engine takes its gains in Q3.13 and c is Q6.18, so both read 1.0.
  localparam int GAMMA_ONE = 8192;
  localparam int INIT_GAIN = 7168;
  localparam int GAIN_ONE = 1 << 18;

  // VERIFY commits a reloaded set within 9 dB of the live one
  localparam logic [31:0] VERIFY_MARGIN = 32'h0200;
  localparam logic [31:0] DEFAULT_MARGIN = 32'h1425;

  // alignment estimate: ILC_CTRL.ALIGN_FIXED and a search window around the plant delay
  localparam int ALIGN_FIXED_BIT = 6;
  localparam int SEARCH_MARGIN = 8;
  localparam int SEARCH_LAGS = 16;
  localparam int ALIGN_KNOWN_BIT = 31;

  // run settings, overridden by plusargs
  int loop_delay;
  real compression;
  int iterations;
  int log2_l;
  int log2_n;
  real orx_noise;

  longint unsigned max_clocks;
  longint unsigned cycle;

  logic clk;
  logic rst_n;

  logic [CHAINS-1:0] tx_valid;
  logic [CHAINS-1:0] tx_slot;
  pair_t [CHAINS-1:0] tx_pair;
  logic [CHAINS-1:0] dac_valid;
  pair_t [CHAINS-1:0] dac_pair;
  logic orx_valid;
  logic [4*ORX_WIDTH-1:0] orx_pair;
  logic [1:0] orx_over;
  logic [1:0] orx_sel;

  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  ozk_dpd #(
      .CHAINS   (CHAINS),
      .BRANCHES (BRANCHES),
      .ORX_WIDTH(ORX_WIDTH)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_tx_valid (tx_valid),
      .i_tx_slot  (tx_slot),
      .i_tx_pair  (tx_pair),
      .o_dac_valid(dac_valid),
      .o_dac_pair (dac_pair),
      .i_orx_valid(orx_valid),
      .i_orx_pair (orx_pair),
      .i_orx_over (orx_over),
      .o_orx_sel  (orx_sel),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .i_pprot    (3'b000),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_irq      (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // watchdog
  initial begin
    if (!$value$plusargs("MAX_CLOCKS=%d", max_clocks)) max_clocks = 2000000;
    if (!$value$plusargs("LOOP_DELAY=%d", loop_delay)) loop_delay = LOOP_DELAY;
    if (!$value$plusargs("COMPRESSION=%f", compression)) compression = COMPRESSION;
    if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = ITERATIONS;
    if (!$value$plusargs("LOG2_L=%d", log2_l)) log2_l = LOG2_L;
    if (!$value$plusargs("LOG2_N=%d", log2_n)) log2_n = LOG2_N;
    if (!$value$plusargs("ORX_NOISE=%f", orx_noise)) orx_noise = 0.0;
    run_name = "seq_smoke";
    if ($test$plusargs("NOISE_CHECK")) run_name = "seq_noise";
    if ($test$plusargs("PEAK_CHECK")) run_name = "seq_peak";
    cycle = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_clocks) begin
      $display("FAIL seq_smoke: watchdog after %0d clocks", cycle);
      $finish;
    end
  end

  // traffic
  real tone_freq[TONES];
  real tone_phase[TONES];
  real traffic_scale = 1.0;
  longint unsigned sample_index;

  function automatic logic signed [15:0] to_sample(real value);
    real scaled;
    scaled = value * 32768.0;
    if (scaled > 32767.0) scaled = 32767.0;
    if (scaled < -32768.0) scaled = -32768.0;
    return 16'(int'($rtoi(scaled >= 0.0 ? scaled + 0.5 : scaled - 0.5)));
  endfunction

  function automatic iq_t traffic_sample(longint unsigned n, int chain);
    real re;
    real im;
    real angle;
    iq_t sample;
    re = 0.0;
    im = 0.0;
    for (int k = 0; k < TONES; k++) begin
      angle = 2.0 * 3.14159265358979 * tone_freq[k] * real'(n) + tone_phase[k] + real'(chain);
      re += traffic_scale * TONE_AMPLITUDE * $cos(angle);
      im += traffic_scale * TONE_AMPLITUDE * $sin(angle);
    end
    sample.i = to_sample(re);
    sample.q = to_sample(im);
    return sample;
  endfunction

  initial begin
    for (int k = 0; k < TONES; k++) begin
      tone_freq[k]  = (real'($urandom_range(0, 2000)) - 1000.0) / 1000.0 * 0.14;
      tone_phase[k] = real'($urandom_range(0, 6283)) / 1000.0;
    end
    sample_index = 0;
  end

  logic slots_on = 1'b1;

  always @(posedge clk) begin
    for (int c = 0; c < CHAINS; c++) begin
      tx_valid[c] <= rst_n;
      tx_slot[c] <= rst_n && slots_on && (sample_index / 2) % 64'(SLOT_PAIRS) == 0;
      tx_pair[c][0] <= traffic_sample(sample_index, c);
      tx_pair[c][1] <= traffic_sample(sample_index + 1, c);
    end
    sample_index <= sample_index + 2;
  end

  // plant
  pair_t history[PLANT_CLOCKS];
  logic history_valid[PLANT_CLOCKS];

  function automatic logic signed [ORX_WIDTH-1:0] to_orx(real value);
    real scaled;
    scaled = value * ORX_SCALE;
    if (scaled > ORX_SCALE - 1.0) scaled = ORX_SCALE - 1.0;
    if (scaled < -ORX_SCALE) scaled = -ORX_SCALE;
    return ORX_WIDTH'(int'($rtoi(scaled >= 0.0 ? scaled + 0.5 : scaled - 0.5)));
  endfunction

  // Gaussian sample of unit variance, by the Box-Muller method
  function automatic real gaussian();
    real first;
    real second;
    first  = (real'($urandom) + 1.0) / 4294967297.0;
    second = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(first)) * $cos(2.0 * 3.14159265358979 * second);
  endfunction

  always @(posedge clk) begin
    pair_t observed;
    observed = '0;
    for (int c = 0; c < CHAINS; c++) begin
      if (int'(orx_sel) == c) observed = dac_pair[c];
    end
    history[0] <= observed;
    history_valid[0] <= rst_n;
    for (int d = 1; d < PLANT_CLOCKS; d++) begin
      history[d] <= history[d-1];
      history_valid[d] <= history_valid[d-1];
    end
    orx_valid <= history_valid[PLANT_CLOCKS-1];
    orx_over  <= '0;
    for (int lane = 0; lane < 2; lane++) begin
      real re;
      real im;
      real power;
      re = real'(history[PLANT_CLOCKS-1][lane].i) / 32768.0;
      im = real'(history[PLANT_CLOCKS-1][lane].q) / 32768.0;
      power = re * re + im * im;
      re = re * (1.0 - compression * power);
      im = im * (1.0 - compression * power);
      if (orx_noise > 0.0) begin
        re += orx_noise * gaussian();
        im += orx_noise * gaussian();
      end
      orx_pair[(2*lane+1)*ORX_WIDTH+:ORX_WIDTH] <= to_orx(re);
      orx_pair[2*lane*ORX_WIDTH+:ORX_WIDTH] <= to_orx(im);
    end
  end

  // APB
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    write_done_cycle = cycle;
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  int failures;
  longint unsigned write_done_cycle;

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, value, rdata, error);
    if (error) begin
      $display("seq_smoke: write of 0x%08h to 0x%04h refused", value, addr);
      failures++;
    end
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] value);
    logic error;
    apb(1'b0, addr, '0, value, error);
    if (error) begin
      $display("seq_smoke: read of 0x%04h refused", addr);
      failures++;
    end
  endtask

  function automatic logic [15:0] lut_addr(int chain, int branch, int node);
    return WIN_LUT_BASE + 16'(chain * 'h1000 + branch * 'h100 + node * 4);
  endfunction

  function automatic logic [15:0] chain_reg(int chain, logic [7:0] offset);
    return REG_CHAIN_BASE + REG_CHAIN_STRIDE * 16'(chain) + 16'(offset);
  endfunction

  // run one job and return its status word and clock count
  task automatic wait_job(output logic [31:0] status, output logic [31:0] clocks);
    logic [31:0] irq_status;
    do begin
      repeat (64) @(posedge clk);
      read_reg(REG_JOB_STATUS, status);
    end while (status[0]);
    read_reg(REG_JOB_CLOCKS, clocks);
    read_reg(REG_IRQ_STATUS, irq_status);
    write_reg(REG_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_JOB_DONE] == (status[20:16] != 5'd0) ||
        irq_status[IRQ_JOB_ERROR] == (status[20:16] == 5'd0)) begin
      $display("seq_smoke: interrupt status 0x%0h does not match result %0d", irq_status,
               status[20:16]);
      failures++;
    end
    if (irq_status[IRQ_NMSE_ALARM]) begin
      $display("seq_smoke: unexpected NMSE alarm");
      failures++;
    end
  endtask

  task automatic run_job(input job_e job, input logic use_ref, output logic [31:0] status,
                         output logic [31:0] clocks);
    write_reg(REG_JOB_CMD, 32'(job) | (32'(CHAIN) << 4) | (32'(use_ref) << 8));
    wait_job(status, clocks);
  endtask

  task automatic run_job_word(input logic [31:0] command, output logic [31:0] status,
                              output logic [31:0] clocks);
    write_reg(REG_JOB_CMD, command);
    wait_job(status, clocks);
  endtask

  // every log entry must be the one expected, ERR_NONE expects none
  task automatic check_log(input err_e expected, input string job);
    logic [31:0] value;
    int count;
    read_reg(REG_LOG_STATUS, value);
    count = int'(value[4:0]);
    if (expected != ERR_NONE && count != 1) begin
      $display("seq_smoke: %s left %0d log entries, expected one", job, count);
      failures++;
    end
    for (int entry = 0; entry < count; entry++) begin
      read_reg(REG_LOG_DATA, value);
      if (err_e'(value[4:0]) != expected || int'(value[9:8]) != CHAIN) begin
        $display("seq_smoke: %s logged code %0d chain %0d phase %0d", job, value[4:0], value[9:8],
                 value[15:12]);
        failures++;
      end
    end
  endtask

  // chain back in traffic with a committed bank live
  task automatic check_live(input string job, output logic [1:0] live);
    logic [31:0] value;
    read_reg(chain_reg(CHAIN, CH_STATUS), value);
    live = value[1:0];
    if (value[1:0] == 2'(SEL_BYPASS) || value[13:12] != 2'(TRIAL_IDLE) || value[21]) begin
      $display("seq_smoke: %s left chain status 0x%08h", job, value);
      failures++;
    end
    if (value[value[1:0]==2'(SEL_BANK1)?7 : 5-:2] != 2'(BANK_COMMITTED)) begin
      $display("seq_smoke: %s left the live bank uncommitted, status 0x%08h", job, value);
      failures++;
    end
    if (u_dut.src_play != '0) begin
      $display("seq_smoke: %s left a chain on playback", job);
      failures++;
    end
  endtask

  task automatic read_nmse(input logic candidate, output real nmse_db);
    logic [31:0] error_norm;
    logic [31:0] reference_norm;
    logic [ 7:0] offset;
    offset = candidate ? CH_NMSE_CAND_ERR : CH_NMSE_LIVE_ERR;
    read_reg(chain_reg(CHAIN, offset), error_norm);
    read_reg(chain_reg(CHAIN, offset + 8'h4), reference_norm);
    nmse_db = 10.0 * $log10(fp32_value(error_norm) / fp32_value(reference_norm));
  endtask

  function automatic real fp32_value(logic [31:0] word);
    real mantissa;
    int  exponent;
    if (word[30:23] == 8'd0) return 0.0;
    mantissa = 1.0 + real'(word[22:0]) / 8388608.0;
    exponent = int'(word[30:23]) - 127;
    return (word[31] ? -mantissa : mantissa) * (2.0 ** exponent);
  endfunction

  string summary;
  string run_name;
  logic [31:0] ilc_ctrl;

  // alignment starts and the step 2 g / (Jmin + Jmax) expected from the
  // measured gain extremes and the init gain written to ILC_INIT_GAIN
  localparam int AUTO_STEP_BIT = 5;
  localparam longint STEP_NUMERATOR = longint'(INIT_GAIN) << 13;
  localparam longint STEP_LIMIT = 65535;
  int align_starts;
  longint expected_step;

  always @(posedge clk) begin
    if (!rst_n) begin
      align_starts  <= 0;
      expected_step <= -1;
    end else begin
      if (u_dut.align_start) align_starts <= align_starts + 1;
      if (u_dut.gain_extremes_valid) begin
        if (longint'(u_dut.jmin) + longint'(u_dut.jmax) == 0) begin
          expected_step <= STEP_LIMIT;
        end else begin
          expected_step <= STEP_NUMERATOR / (longint'(u_dut.jmin) + longint'(u_dut.jmax)) >
              STEP_LIMIT ? STEP_LIMIT :
              STEP_NUMERATOR / (longint'(u_dut.jmin) + longint'(u_dut.jmax));
        end
      end
    end
  end

  // PLAY buffers read by the correlator, which reads PLAY only for H^H r
  longint unsigned play_read_cycle[2];

  always @(posedge clk) begin
    if (!rst_n) play_read_cycle <= '{0, 0};
    if (u_dut.cap_corr_req.req && u_dut.cap_corr_req.mem == CAP_MEM_PLAY0) begin
      play_read_cycle[0] <= cycle;
    end
    if (u_dut.cap_corr_req.req && u_dut.cap_corr_req.mem == CAP_MEM_PLAY1) begin
      play_read_cycle[1] <= cycle;
    end
  end

  // u(k+1) goes to the PLAY buffer that u(k) is not in, starting from u1 in
  // PLAY0, and the tracking pass writes PLAY0
  task automatic check_rhs_buffer(input string job, input longint unsigned started,
                                  input int buffer);
    for (int b = 0; b < 2; b++) begin
      if ((play_read_cycle[b] > started) != (b == buffer)) begin
        $display("seq_smoke: %s fit read PLAY%0d %0s", job, b, b == buffer ? "never" : "as well");
        failures++;
      end
    end
  endtask

  // the plant's alignment programmed as known, with ALIGN_FIXED chosen
  task automatic program_alignment(input logic fixed);
    write_reg(REG_ILC_CTRL, ilc_ctrl | (32'(fixed) << ALIGN_FIXED_BIT));
    write_reg(chain_reg(CHAIN, CH_ALIGN_DELAY), 32'(loop_delay) | (32'd1 << ALIGN_KNOWN_BIT));
    write_reg(chain_reg(CHAIN, CH_ALIGN_FRAC), 32'd0);
    write_reg(chain_reg(CHAIN, CH_ALIGN_GAIN_I), 32'(GAIN_ONE));
    write_reg(chain_reg(CHAIN, CH_ALIGN_GAIN_Q), 32'd0);
    write_reg(chain_reg(CHAIN, CH_ALIGN_STEP), 32'(GAMMA_ONE));
  endtask

  task automatic read_alignment(output logic [31:0] words[5]);
    read_reg(chain_reg(CHAIN, CH_ALIGN_DELAY), words[0]);
    read_reg(chain_reg(CHAIN, CH_ALIGN_FRAC), words[1]);
    read_reg(chain_reg(CHAIN, CH_ALIGN_GAIN_I), words[2]);
    read_reg(chain_reg(CHAIN, CH_ALIGN_GAIN_Q), words[3]);
    read_reg(chain_reg(CHAIN, CH_ALIGN_STEP), words[4]);
  endtask

  // REF_CAPTURE with JOB_CMD.SLOT_START, sent just after a slot strobe, so a
  // capture from the next valid pair would not start on a slot
  localparam int SLOT_START_BIT = 9;
  localparam int SLOT_SAMPLES = 2 * SLOT_PAIRS;
  localparam int CHECKED_SAMPLES = 8;

  task automatic slot_start_capture(output string figures);
    logic [31:0] status;
    logic [31:0] clocks;
    logic [31:0] word;
    iq_t ref_sample[CHECKED_SAMPLES];
    iq_t expected;
    longint unsigned slot_index;
    int mismatches;
    do @(posedge clk); while (!tx_slot[CHAIN]);
    slot_index = sample_index / SLOT_SAMPLES;
    repeat (16) @(posedge clk);
    run_job_word(32'(JOB_REF_CAPTURE) | (32'(CHAIN) << 4) | (32'd1 << SLOT_START_BIT), status,
                 clocks);
    if (status[20:16] != 5'd0) begin
      $display("seq_smoke: REF_CAPTURE from a slot strobe ended with code %0d", status[20:16]);
      failures++;
    end
    check_log(ERR_NONE, "REF_CAPTURE from a slot strobe");
    write_reg(REG_CAP_WINDOW_PAGE, 32'(CAP_MEM_REF));
    for (int n = 0; n < CHECKED_SAMPLES; n++) begin
      read_reg(WIN_CAP_BASE + 16'(8 * n), word);
      ref_sample[n].i = word[15:0];
      read_reg(WIN_CAP_BASE + 16'(8 * n + 4), word);
      ref_sample[n].q = word[15:0];
    end

    // REF sample 0 must be lane 0 of the first slot pair after the command
    mismatches = 0;
    for (int n = 0; n < CHECKED_SAMPLES; n++) begin
      expected = traffic_sample((slot_index + 1) * SLOT_SAMPLES + 64'(n), CHAIN);
      if (ref_sample[n] != expected) mismatches++;
    end
    if (mismatches != 0) begin
      $display(
          "seq_smoke: REF from a slot strobe differs from the slot start in %0d of %0d samples",
          mismatches, CHECKED_SAMPLES);
      failures++;
    end
    figures = $sformatf(
        "REF_CAPTURE from a slot strobe in %0d clocks, %0d of %0d samples off",
        clocks,
        mismatches,
        CHECKED_SAMPLES
    );
  endtask

  // ABORT bound, ABORT_FIXED + W + R clocks from the edge that completes the
  // JOB_CMD write to the first edge with o_irq high
  localparam int ABORT_FIXED = 256;
  localparam int SOLVE_BUDGET = 35000;
  localparam int SEARCH_PASS_BOUND = 5000;
  localparam int SEARCH_PASS_LAGS = 16;
  localparam int REFINE_BOUND = 4000;
  localparam int STROBE_TIMEOUT_SWEEP = 6000;

  function automatic longint abort_bound(job_e job, phase_e phase, int search_lags);
    longint pairs;
    longint wait_clocks;
    pairs = 64'd1 << (log2_n - 1);
    wait_clocks = 0;
    case (phase)
      PHASE_INIT, PHASE_UPDATE, PHASE_VERIFY: wait_clocks = pairs;
      PHASE_ALIGN: begin
        wait_clocks = SEARCH_PASS_BOUND * ((search_lags + 2 + SEARCH_PASS_LAGS - 1) / SEARCH_PASS_LAGS)
            + pairs + REFINE_BOUND;
      end
      PHASE_FIT, PHASE_SOLVE, PHASE_LUT: wait_clocks = SOLVE_BUDGET;
      PHASE_BASELINE: wait_clocks = job == JOB_IDENTIFY ? SOLVE_BUDGET : pairs;
      PHASE_RESTORE: wait_clocks = job == JOB_TRACK ? 0 : pairs;
      default: wait_clocks = 0;
    endcase
    return ABORT_FIXED + wait_clocks;
  endfunction

  // starts the job, sends ABORT a few clocks into the given phase and checks
  // the time to the interrupt against the bound
  task automatic abort_in_phase(input job_e job, input logic use_ref, input phase_e phase,
                                input int search_lags, output int clocks_taken, output logic seen);
    logic [31:0] status;
    logic [31:0] clocks;
    logic [1:0] live;
    logic [31:0] fraction;
    longint unsigned started;
    longint unsigned sent;
    longint bound;
    string what;
    what = $sformatf("ABORT of job %0d in phase %0d", job, phase);
    clocks_taken = 0;
    write_reg(REG_JOB_CMD, 32'(job) | (32'(CHAIN) << 4) | (32'(use_ref) << 8));
    started = cycle;
    seen = 1'b0;
    while (u_dut.job_status.busy || cycle < started + 4) begin
      @(posedge clk);
      if (u_dut.job_status.busy && u_dut.job_status.phase == phase) begin
        seen = 1'b1;
        break;
      end
    end
    if (seen) begin
      repeat (3) @(posedge clk);
      write_reg(REG_JOB_CMD, 32'(JOB_ABORT));
      sent = write_done_cycle;
      while (!irq) @(posedge clk);
      clocks_taken = int'(cycle - sent);
      bound = abort_bound(job, phase, search_lags);
      if (longint'(clocks_taken) > bound) begin
        $display("seq_smoke: %s took %0d clocks, bound %0d", what, clocks_taken, bound);
        failures++;
      end
    end
    wait_job(status, clocks);
    if (!seen) begin
      $display("seq_smoke: job %0d never showed phase %0d, result %0d", job, phase, status[20:16]);
    end
    if (seen && phase != PHASE_RESTORE && phase != PHASE_DECIDE &&
        status[20:16] != 5'(ERR_ABORTED)) begin
      $display("seq_smoke: %s ended with code %0d", what, status[20:16]);
      failures++;
    end
    if (status[20:16] == 5'(ERR_ABORTED)) begin
      check_log(ERR_ABORTED, what);
    end else begin
      // an unexpected error is shown with the log, rejections and alignment
      if (!seen && status[20:16] != 5'(ERR_NONE)) begin
        read_reg(REG_CAP_REJECTS, clocks);
        $display("seq_smoke: %s: rejections by reason 0x%08h", what, clocks);
        read_reg(chain_reg(CHAIN, CH_ALIGN_DELAY), clocks);
        read_reg(chain_reg(CHAIN, CH_ALIGN_FRAC), fraction);
        $display("seq_smoke: %s: delay word 0x%08h, fraction word 0x%04h", what, clocks,
                 fraction[15:0]);
      end
      read_reg(REG_LOG_STATUS, status);
      for (int entry = 0; entry < int'(status[4:0]); entry++) begin
        read_reg(REG_LOG_DATA, clocks);
        if (!seen)
          $display("seq_smoke: %s: log code %0d, phase %0d", what, clocks[4:0], clocks[15:12]);
      end
    end
    check_live(what, live);
  endtask

  // ABORT in every phase of IDENTIFY, then of TRACK with the slot strobes stopped
  task automatic abort_sweep(output string figures);
    int clocks_taken;
    logic seen;
    logic [15:0] identify_phases;
    logic [15:0] track_phases;
    logic [15:0] seen_phases;
    figures = "";
    write_reg(REG_ILC_CTRL, ilc_ctrl);
    write_reg(REG_CAP_SEARCH_WINDOW, 32'(loop_delay - SEARCH_MARGIN) | (32'(SEARCH_LAGS) << 16));
    seen_phases = '0;
    for (int phase = PHASE_REF; phase <= PHASE_RESTORE; phase++) begin
      abort_in_phase(JOB_IDENTIFY, 1'b0, phase_e'(phase), SEARCH_LAGS, clocks_taken, seen);
      seen_phases[phase] = seen;
      if (seen) figures = {figures, $sformatf(" I%0d:%0d", phase, clocks_taken)};
    end

    // solve and LUT build may hide under the baseline, every other phase must show
    identify_phases = '0;
    foreach (identify_phases[phase]) begin
      identify_phases[phase] = phase inside {PHASE_REF, PHASE_SETTLE, PHASE_INIT, PHASE_CAPTURE,
          PHASE_ALIGN, PHASE_UPDATE, PHASE_BASELINE, PHASE_TRIAL, PHASE_VERIFY, PHASE_DECIDE,
          PHASE_RESTORE};
    end
    if ((seen_phases & identify_phases) != identify_phases) begin
      $display("seq_smoke: IDENTIFY showed phases 0x%04h to abort, expected 0x%04h", seen_phases,
               identify_phases);
      failures++;
    end

    program_alignment(1'b1);
    write_reg(REG_STROBE_TIMEOUT, 32'(STROBE_TIMEOUT_SWEEP));
    slots_on = 1'b0;
    seen_phases = '0;
    for (int phase = PHASE_REF; phase <= PHASE_RESTORE; phase++) begin
      abort_in_phase(JOB_TRACK, 1'b0, phase_e'(phase), SEARCH_LAGS, clocks_taken, seen);
      seen_phases[phase] = seen;
      if (seen) figures = {figures, $sformatf(" T%0d:%0d", phase, clocks_taken)};
    end
    slots_on = 1'b1;
    track_phases = '0;
    foreach (track_phases[phase]) begin
      track_phases[phase] = phase inside {PHASE_CAPTURE, PHASE_UPDATE, PHASE_FIT, PHASE_SOLVE,
          PHASE_LUT, PHASE_TRIAL, PHASE_VERIFY, PHASE_DECIDE, PHASE_RESTORE};
    end
    if (seen_phases != track_phases) begin
      $display("seq_smoke: TRACK showed phases 0x%04h to abort, expected 0x%04h", seen_phases,
               track_phases);
      failures++;
    end
  endtask

  // REF_CAPTURE, IDENTIFY, MONITOR, TRACK and an ABORT on the Macro datapath
  task automatic macro_sequence();
    logic [31:0] status;
    logic [31:0] clocks;
    logic [31:0] identify_clocks;
    logic [1:0] live;
    logic [1:0] live_before;
    real live_db;
    real cand_db;
    real monitor_db;
    real track_db;
    real verify_db;
    logic [31:0] value;
    logic shadow;
    logic [31:0] nodes[LUT_NODES];
    logic [31:0] aligned[5];
    logic [31:0] programmed[5];
    real estimated_delay;
    int starts_before;
    logic [31:0] log_word;
    string abort_figures;
    longint unsigned job_started;
    string slot_figures;

    // The first identification estimates the alignment itself, starting from
    // registers that hold no alignment.
    write_reg(REG_ILC_CTRL, ilc_ctrl | (32'd1 << AUTO_STEP_BIT));
    write_reg(chain_reg(CHAIN, CH_ALIGN_DELAY), 32'd0);
    write_reg(REG_CAP_SEARCH_WINDOW, 32'(loop_delay - SEARCH_MARGIN) | (32'(SEARCH_LAGS) << 16));

    // reference, then identification on it
    run_job(JOB_REF_CAPTURE, 1'b0, status, clocks);
    $display("seq_smoke: REF_CAPTURE result %0d in %0d clocks", status[20:16], clocks);
    if (status[20:16] != 5'd0) failures++;
    check_log(ERR_NONE, "REF_CAPTURE");

    job_started = cycle;
    run_job(JOB_IDENTIFY, !$test$plusargs("OWN_REF"), status, clocks);
    identify_clocks = clocks;
    check_rhs_buffer("IDENTIFY", job_started, iterations % 2);
    $display("seq_smoke: IDENTIFY result %0d in %0d clocks", status[20:16], clocks);
    if (status[20:16] != 5'd0) failures++;
    check_log(ERR_NONE, "IDENTIFY");
    check_live("IDENTIFY", live);
    read_alignment(aligned);
    estimated_delay = real'(aligned[0][ALIGN_DELAY_W-1:0]) + real'(aligned[1][ALIGN_FRAC_W-1:0]) /
        65536.0;
    $display("seq_smoke: estimated alignment delay %.4f, c = (%0d, %0d), step %0d",
             estimated_delay, $signed(aligned[2][ALIGN_GAIN_W-1:0]),
             $signed(aligned[3][ALIGN_GAIN_W-1:0]), aligned[4][STEP_W-1:0]);
    if (!aligned[0][ALIGN_KNOWN_BIT] || int'(aligned[0][ALIGN_DELAY_W-1:0]) != loop_delay) begin
      $display("seq_smoke: estimated delay word 0x%08h, plant delay %0d", aligned[0], loop_delay);
      failures++;
    end
    if (align_starts != 1 || longint'(aligned[4][STEP_W-1:0]) != expected_step) begin
      $display("seq_smoke: %0d alignment starts, step %0d, expected %0d", align_starts,
               aligned[4][STEP_W-1:0], expected_step);
      failures++;
    end
    read_nmse(1'b0, live_db);
    read_nmse(1'b1, cand_db);
    if (!(cand_db < live_db - 1.0)) begin
      $display("seq_smoke: candidate NMSE %.1f dB not 1 dB below %.1f dB", cand_db, live_db);
      failures++;
    end

    // live capture through the committed set
    run_job(JOB_MONITOR, 1'b0, status, clocks);
    read_nmse(1'b0, monitor_db);
    $display("seq_smoke: MONITOR result %0d in %0d clocks, NMSE %.1f dB", status[20:16], clocks,
             monitor_db);
    if (status[20:16] != 5'd0 || !(monitor_db < cand_db + 6.0)) failures++;
    check_log(ERR_NONE, "MONITOR");

    // tracking commits or rolls back, and either way the chain stays live
    live_before = live;
    job_started = cycle;
    run_job(JOB_TRACK, 1'b0, status, clocks);
    check_rhs_buffer("TRACK", job_started, 0);
    read_nmse(1'b1, track_db);
    $display("seq_smoke: TRACK result %0d in %0d clocks, candidate NMSE %.1f dB", status[20:16],
             clocks, track_db);
    if (status[20:16] == 5'(ERR_NOT_BETTER)) begin
      check_log(ERR_NOT_BETTER, "TRACK");
      check_live("TRACK", live);
      if (live != live_before) begin
        $display("seq_smoke: TRACK rollback changed the live bank");
        failures++;
      end
    end else begin
      if (status[20:16] != 5'd0) failures++;
      check_log(ERR_NONE, "TRACK");
      check_live("TRACK", live);
    end

    // the shadow bank reloaded through APB, verified against the live set
    read_reg(chain_reg(CHAIN, CH_STATUS), value);
    shadow = value[14];
    for (int node = 0; node < LUT_NODES; node++) begin
      read_reg(lut_addr(CHAIN, 0, node), nodes[node]);
    end
    for (int node = 0; node < LUT_NODES; node++) begin
      write_reg(lut_addr(CHAIN, 0, node), nodes[node]);
    end
    read_reg(chain_reg(CHAIN, CH_STATUS), value);
    if (value[shadow?7 : 5-:2] != 2'(BANK_LOADED) || value[shadow?11 : 9-:2] != 2'(OWNER_APB)) begin
      $display("seq_smoke: APB load left chain status 0x%08h", value);
      failures++;
    end
    write_reg(REG_MARGIN, VERIFY_MARGIN);
    run_job(JOB_VERIFY, 1'b0, status, clocks);
    write_reg(REG_MARGIN, DEFAULT_MARGIN);
    read_nmse(1'b1, verify_db);
    $display("seq_smoke: VERIFY result %0d in %0d clocks, candidate NMSE %.1f dB", status[20:16],
             clocks, verify_db);
    if (status[20:16] != 5'd0) failures++;
    check_log(ERR_NONE, "VERIFY");
    check_live("VERIFY", live);
    if (live != (shadow ? SEL_BANK1 : SEL_BANK0)) begin
      $display("seq_smoke: VERIFY did not make the loaded bank live");
      failures++;
    end

    // ALIGN_FIXED keeps the programmed alignment, and refuses a job without one
    write_reg(REG_ILC_CTRL, ilc_ctrl | (32'd1 << ALIGN_FIXED_BIT));
    write_reg(chain_reg(CHAIN, CH_ALIGN_DELAY), 32'(loop_delay));
    run_job(JOB_IDENTIFY, 1'b1, status, clocks);
    $display("seq_smoke: fixed IDENTIFY without alignment result %0d", status[20:16]);
    if (status[20:16] != 5'(ERR_NO_ALIGNMENT)) failures++;
    check_log(ERR_NO_ALIGNMENT, "fixed IDENTIFY");

    program_alignment(1'b1);
    read_alignment(programmed);
    starts_before = align_starts;
    run_job(JOB_IDENTIFY, 1'b1, status, clocks);
    read_alignment(aligned);
    $display("seq_smoke: fixed IDENTIFY result %0d in %0d clocks", status[20:16], clocks);
    if (status[20:16] == 5'(ERR_NOT_BETTER)) begin
      check_log(ERR_NOT_BETTER, "fixed IDENTIFY");
    end else begin
      if (status[20:16] != 5'd0) failures++;
      check_log(ERR_NONE, "fixed IDENTIFY");
    end
    check_live("fixed IDENTIFY", live);
    if (aligned != programmed || align_starts != starts_before) begin
      $display("seq_smoke: fixed IDENTIFY changed the alignment registers or started %0d estimates",
               align_starts - starts_before);
      failures++;
    end

    // abort in the middle of the iterations
    live_before = live;
    write_reg(REG_JOB_CMD, 32'(JOB_IDENTIFY) | (32'(CHAIN) << 4));
    repeat (2500) @(posedge clk);
    write_reg(REG_JOB_CMD, 32'(JOB_ABORT));
    wait_job(status, clocks);
    $display("seq_smoke: ABORT during IDENTIFY result %0d after %0d clocks", status[20:16], clocks);
    if (status[20:16] != 5'(ERR_ABORTED)) failures++;
    check_log(ERR_ABORTED, "ABORT");
    check_live("ABORT", live);
    if (live != live_before) begin
      $display("seq_smoke: ABORT changed the live bank");
      failures++;
    end

    // The plant delay sits on the lower guard lag, so the estimate must fail
    // and leave the alignment unknown.
    live_before = live;
    write_reg(REG_ILC_CTRL, ilc_ctrl);
    write_reg(REG_CAP_SEARCH_WINDOW, 32'(loop_delay + 1) | (32'(SEARCH_LAGS) << 16));
    run_job(JOB_IDENTIFY, 1'b1, status, clocks);
    read_alignment(aligned);
    $display("seq_smoke: IDENTIFY with the delay outside the window result %0d, delay word 0x%08h",
             status[20:16], aligned[0]);
    if (status[20:16] != 5'(ERR_OUT_OF_WINDOW) || aligned[0][ALIGN_KNOWN_BIT]) failures++;
    read_reg(REG_LOG_STATUS, value);
    read_reg(REG_LOG_DATA, log_word);
    if (value[4:0] != 5'd1 || log_word[4:0] != 5'(ERR_OUT_OF_WINDOW) ||
        log_word[15:12] != 4'(PHASE_ALIGN)) begin
      $display("seq_smoke: failed estimate left %0d log entries, first 0x%08h", value[4:0],
               log_word);
      failures++;
    end
    check_live("IDENTIFY outside the window", live);
    if (live != live_before) begin
      $display("seq_smoke: failed estimate changed the live bank");
      failures++;
    end

    // abort while the estimate runs
    write_reg(REG_CAP_SEARCH_WINDOW, 32'(loop_delay - SEARCH_MARGIN) | (32'(SEARCH_LAGS) << 16));
    write_reg(REG_JOB_CMD, 32'(JOB_IDENTIFY) | (32'(CHAIN) << 4) | (32'd1 << 8));
    wait (u_dut.align_busy);
    write_reg(REG_JOB_CMD, 32'(JOB_ABORT));
    wait_job(status, clocks);
    $display("seq_smoke: ABORT during the estimate result %0d after %0d clocks", status[20:16],
             clocks);
    if (status[20:16] != 5'(ERR_ABORTED) || u_dut.align_busy) failures++;
    check_log(ERR_ABORTED, "ABORT during the estimate");
    check_live("ABORT during the estimate", live);
    if (live != live_before) begin
      $display("seq_smoke: ABORT during the estimate changed the live bank");
      failures++;
    end

    slot_start_capture(slot_figures);
    $display("seq_smoke: %s", slot_figures);

    abort_sweep(abort_figures);
    $display("seq_smoke: ABORT clocks by job and phase%s", abort_figures);

    summary = $sformatf(
        "IDENTIFY committed in %0d clocks with delay %.4f estimated (plant %0d), NMSE bypass %.1f dB, candidate %.1f dB, monitor %.1f dB, track %.1f dB, verify %.1f dB, abort after %0d clocks",
        identify_clocks,
        estimated_delay,
        loop_delay,
        live_db,
        cand_db,
        monitor_db,
        track_db,
        verify_db,
        clocks
    );
  endtask

  // the Small-cell build has no fit yet, so IDENTIFY is refused at its start
  task automatic small_sequence();
    logic [31:0] status;
    logic [31:0] clocks;
    logic [1:0] live;
    real bypass_db;
    real live_db;
    real cand_db;
    real monitor_db;

    // bypass score first
    run_job(JOB_MONITOR, 1'b0, status, clocks);
    read_nmse(1'b0, bypass_db);
    if (status[20:16] != 5'd0) failures++;
    check_log(ERR_NONE, "bypass MONITOR");

    run_job(JOB_REF_CAPTURE, 1'b0, status, clocks);
    if (status[20:16] != 5'd0) failures++;
    check_log(ERR_NONE, "REF_CAPTURE");

    // the bin fitter takes the place of the correlator and solver
    run_job(JOB_IDENTIFY, 1'b1, status, clocks);
    $display("seq_smoke: Small-cell IDENTIFY result %0d in %0d clocks", status[20:16], clocks);
    if (status[20:16] != 5'd0) failures++;
    check_log(ERR_NONE, "IDENTIFY");
    check_live("IDENTIFY", live);
    read_nmse(1'b0, live_db);
    read_nmse(1'b1, cand_db);
    if (!(cand_db < live_db - 1.0)) begin
      $display("seq_smoke: candidate NMSE %.1f dB not 1 dB below %.1f dB", cand_db, live_db);
      failures++;
    end

    // live capture through the committed set
    run_job(JOB_MONITOR, 1'b0, status, clocks);
    read_nmse(1'b0, monitor_db);
    if (status[20:16] != 5'd0 || !(monitor_db < cand_db + 6.0) || !(monitor_db < bypass_db - 6.0))
    begin
      $display("seq_smoke: Small-cell MONITOR result %0d, %.1f dB, bypass %.1f dB", status[20:16],
               monitor_db, bypass_db);
      failures++;
    end
    check_log(ERR_NONE, "MONITOR");
    summary = $sformatf(
        "Small-cell IDENTIFY committed, candidate %.1f dB, MONITOR %.1f dB against bypass %.1f dB",
        cand_db,
        monitor_db,
        bypass_db
    );
  endtask

  // The noise energy kept by an IDENTIFY with L of 2 or more, times the samples
  // of a capture, must match the error energy of a MONITOR behind it, whose
  // distortion lies far below the ORx noise. The two estimates spread by about
  // 0.12 dB (one standard deviation) at N = 4,096, so 0.5 dB is allowed.
  localparam real NOISE_TOLERANCE_DB = 0.5;

  task automatic noise_sequence();
    logic [31:0] status;
    logic [31:0] clocks;
    logic [31:0] error_norm;
    real noise_energy;
    real monitor_energy;
    real ratio_db;
    real monitor_db;
    program_alignment(1'b1);
    run_job(JOB_REF_CAPTURE, 1'b0, status, clocks);
    if (status[20:16] != 5'd0) failures++;
    run_job(JOB_IDENTIFY, 1'b1, status, clocks);
    $display("seq_noise: IDENTIFY result %0d in %0d clocks", status[20:16], clocks);
    if (status[20:16] != 5'd0) failures++;
    noise_energy = fp32_value(u_dut.u_seq.u_trial.noise_r[CHAIN]) * real'(1 << log2_n);

    run_job(JOB_MONITOR, 1'b0, status, clocks);
    if (status[20:16] != 5'd0) failures++;
    read_reg(chain_reg(CHAIN, CH_NMSE_LIVE_ERR), error_norm);
    read_nmse(1'b0, monitor_db);
    monitor_energy = fp32_value(error_norm);
    if (noise_energy > 0.0 && monitor_energy > 0.0) begin
      ratio_db = 10.0 * $log10(noise_energy / monitor_energy);
    end else begin
      ratio_db = 1.0e9;
    end
    $display("seq_noise: noise energy %g, MONITOR error energy %g (NMSE %.2f dB), ratio %.3f dB",
             noise_energy, monitor_energy, monitor_db, ratio_db);
    if (!(ratio_db <= NOISE_TOLERANCE_DB && ratio_db >= -NOISE_TOLERANCE_DB)) failures++;
    summary = $sformatf(
        "noise energy of IDENTIFY %.3f dB from the MONITOR error energy, at %.2f dB NMSE",
        ratio_db,
        monitor_db
    );
  endtask

  // Verified peak: the kept peak equals the largest |x|^2 in REF, a set
  // identified at half the amplitude is rolled back with ERR_LOW_DRIVE, and it
  // commits once PEAK_TOLERANCE is 0.
  localparam real LOW_DRIVE_SCALE = 0.5;

  task automatic ref_peak(output longint unsigned peak);
    logic [31:0] word;
    longint signed sample_i;
    longint signed sample_q;
    peak = 0;
    write_reg(REG_CAP_WINDOW_PAGE, 32'(CAP_MEM_REF));
    for (int n = 0; n < (1 << log2_n); n++) begin
      read_reg(WIN_CAP_BASE + 16'(8 * n), word);
      sample_i = longint'($signed(word[15:0]));
      read_reg(WIN_CAP_BASE + 16'(8 * n + 4), word);
      sample_q = longint'($signed(word[15:0]));
      if (longint'(sample_i * sample_i + sample_q * sample_q) > longint'(peak)) begin
        peak = longint'(sample_i * sample_i + sample_q * sample_q);
      end
    end
  endtask

  task automatic expect_kept_peak(input string job, input longint unsigned expected);
    logic [31:0] status;
    longint unsigned kept;
    read_reg(chain_reg(CHAIN, CH_STATUS), status);
    kept = longint'(u_dut.u_seq.u_trial.bank_peak_r[CHAIN][status[1:0]==2'(SEL_BANK1)]);
    $display("seq_peak: %s kept peak %0d, largest |x|^2 in REF %0d", job, kept, expected);
    if (kept != expected) failures++;
  endtask

  task automatic peak_sequence();
    logic [31:0] status;
    logic [31:0] clocks;
    logic [1:0] live;
    logic [1:0] first_live;
    longint unsigned full_peak;
    longint unsigned low_peak;
    program_alignment(1'b1);

    // a low margin, so that the NMSE comparison passes and the peak decides
    write_reg(REG_MARGIN, VERIFY_MARGIN);

    // full drive
    run_job(JOB_REF_CAPTURE, 1'b0, status, clocks);
    if (status[20:16] != 5'd0) failures++;
    run_job(JOB_IDENTIFY, 1'b1, status, clocks);
    $display("seq_peak: IDENTIFY at full drive result %0d", status[20:16]);
    if (status[20:16] != 5'd0) failures++;
    check_log(ERR_NONE, "IDENTIFY at full drive");
    check_live("IDENTIFY at full drive", first_live);
    ref_peak(full_peak);
    expect_kept_peak("IDENTIFY at full drive", full_peak);

    // half amplitude, a quarter of the peak power, below the reset floor of one half
    traffic_scale = LOW_DRIVE_SCALE;
    run_job(JOB_REF_CAPTURE, 1'b0, status, clocks);
    if (status[20:16] != 5'd0) failures++;
    ref_peak(low_peak);
    run_job(JOB_IDENTIFY, 1'b1, status, clocks);
    $display("seq_peak: IDENTIFY at half amplitude result %0d", status[20:16]);
    if (status[20:16] != 5'(ERR_LOW_DRIVE)) failures++;
    check_log(ERR_LOW_DRIVE, "IDENTIFY at half amplitude");
    check_live("IDENTIFY at half amplitude", live);
    if (live != first_live) begin
      $display("seq_peak: live selection %0d after the rollback, expected %0d", live, first_live);
      failures++;
    end
    expect_kept_peak("rollback", full_peak);

    // accepted on purpose
    write_reg(REG_PEAK_TOLERANCE, 32'd0);
    run_job(JOB_IDENTIFY, 1'b1, status, clocks);
    $display("seq_peak: IDENTIFY at half amplitude with a floor of 0 result %0d", status[20:16]);
    if (status[20:16] != 5'd0) failures++;
    check_log(ERR_NONE, "IDENTIFY with a floor of 0");
    check_live("IDENTIFY with a floor of 0", live);
    if (live == first_live) begin
      $display("seq_peak: the set identified with a floor of 0 did not go live");
      failures++;
    end
    expect_kept_peak("IDENTIFY with a floor of 0", low_peak);
    traffic_scale = 1.0;
    summary = $sformatf(
        "kept peaks %0d and %0d, rollback with ERR_LOW_DRIVE, commit with a floor of 0",
        full_peak,
        low_peak
    );
  endtask

  initial begin
    failures = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    // configuration
    write_reg(REG_IRQ_ENABLE, 32'hF);
    ilc_ctrl = 32'(iterations) | (32'(log2_l) << 8) | (32'(log2_n) << 12);
    write_reg(REG_ILC_INIT_GAIN, 32'(INIT_GAIN));
    program_alignment(1'b0);
    for (int power = 0; power < 3; power++) begin
      write_reg(chain_reg(CHAIN, CH_COEFF_MAP + 8'(4 * power)), 32'h80 | (32'(power) << 4));
    end

    if (SMALL) begin
      small_sequence();
    end else if ($test$plusargs("NOISE_CHECK")) begin
      noise_sequence();
    end else if ($test$plusargs("PEAK_CHECK")) begin
      peak_sequence();
    end else begin
      macro_sequence();
    end

    if (failures == 0) begin
      $display("PASS %s: %s", run_name, summary);
    end else begin
      $display("FAIL %s: %0d failures, %s", run_name, failures, summary);
    end
    $finish;
  end

endmodule
