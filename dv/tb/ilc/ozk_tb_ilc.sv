module ozk_tb_ilc;
  import ozk_pkg::*;

  localparam int WATCHDOG_CLOCKS = 1_000_000;
  localparam int COND_LATENCY = 6;
  localparam int PASS_GAP = 80;
  localparam int SWITCH_LIMIT = 24;
  localparam int START_LIMIT = 16;
  localparam int FIELDS = 30;
  localparam int GAIN_TOLERANCE = 4;
  localparam int MAX_ROWS = 64;
  localparam int MAX_GAINS = 64;

  // figures from the ILC engine document
  localparam int PASS_ABORT_LIMIT = 4;
  localparam int PLAY_REQUEST_LIMIT = 4;
  localparam int STREAM_TIMEOUT_CLOCKS = 257;
  localparam int AUTO_STEP_CLOCKS = 32;

  localparam int ABORT_SEED = 11;
  localparam int TRIGGERS = 7;
  localparam int STATES = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // dut
  logic play_start = 1'b0;
  cap_mem_e play_source = CAP_MEM_REF;
  logic [3:0] play_log2_n = 4'd10;
  logic play_stop = 1'b0;
  play_stream_t play;
  logic [CAP_INDEX_W-1:0] play_index;
  logic play_new;
  logic play_active;
  cap_mem_e play_buffer;
  cap_req_t play_req;
  cap_rsp_t play_rsp;
  cap_req_t pass_req;
  cap_rsp_t pass_rsp;
  logic cond_start;
  cap_mem_e cond_play_buffer;
  logic [3:0] cond_log2_n;
  cap_mode_e cond_mode;
  logic [2:0] cond_log2_l;
  cond_stream_t cond = '0;
  logic pass_start = 1'b0;
  ilc_pass_e pass_kind = PASS_INIT;
  logic [ILC_ITER_W-1:0] pass_iteration = '0;
  cap_mem_e pass_src = CAP_MEM_PLAY0;
  cap_mem_e pass_dst = CAP_MEM_PLAY1;
  logic [3:0] pass_log2_n = 4'd10;
  cap_mode_e pass_mode = CAP_MODE_AVERAGED;
  ilc_cfg_t cfg = '0;
  align_t align = '0;
  logic pass_busy;
  logic pass_done;
  logic pass_fail;
  err_e pass_err;
  fp32_t err_norm;
  fp32_t ref_norm;
  logic [STEP_W-1:0] step_used;
  logic [ILC_HALVING_W-1:0] halvings;
  logic abort = 1'b0;
  logic gains_valid = 1'b0;
  loop_gain_t jmin = '0;
  loop_gain_t jmax = '0;
  loop_gain_t loop_jmax = '0;
  logic [STEP_W-1:0] auto_step;
  logic auto_step_valid;

  ozk_ilc u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_abort              (abort),
      .i_play_start         (play_start),
      .i_play_source        (play_source),
      .i_play_log2_n        (play_log2_n),
      .i_play_stop          (play_stop),
      .o_play               (play),
      .o_play_index         (play_index),
      .o_play_new           (play_new),
      .o_play_active        (play_active),
      .o_play_buffer        (play_buffer),
      .o_cap_play_req       (play_req),
      .i_cap_play_rsp       (play_rsp),
      .o_cap_pass_req       (pass_req),
      .i_cap_pass_rsp       (pass_rsp),
      .o_cond_start         (cond_start),
      .o_cond_play_buffer   (cond_play_buffer),
      .o_cond_log2_n        (cond_log2_n),
      .o_cond_mode          (cond_mode),
      .o_cond_log2_l        (cond_log2_l),
      .i_cond               (cond),
      .i_pass_start         (pass_start),
      .i_pass_kind          (pass_kind),
      .i_pass_iteration     (pass_iteration),
      .i_pass_src           (pass_src),
      .i_pass_dst           (pass_dst),
      .i_pass_log2_n        (pass_log2_n),
      .i_pass_log2_l        (3'd4),
      .i_pass_mode          (pass_mode),
      .i_cfg                (cfg),
      .i_align              (align),
      .o_pass_busy          (pass_busy),
      .o_pass_done          (pass_done),
      .o_pass_fail          (pass_fail),
      .o_pass_err           (pass_err),
      .o_err_norm           (err_norm),
      .o_ref_norm           (ref_norm),
      .o_step_used          (step_used),
      .o_halvings           (halvings),
      .i_gain_extremes_valid(gains_valid),
      .i_jmin               (jmin),
      .i_jmax               (jmax),
      .i_loop_jmax          (loop_jmax),
      .o_auto_step          (auto_step),
      .o_auto_step_valid    (auto_step_valid)
  );

  int errors = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, message);
  endtask

  // capture memory model, four slots per word
  logic [31:0] ref_mem[CAP_MAX_N];
  logic [35:0] play_mem[2][CAP_MAX_N];
  logic [35:0] shadow[3][CAP_MAX_N];
  int write_count[2][CAP_WORDS];
  logic [1:0] slot = '0;
  int write_grants = 0;
  logic [OBS_WORD_W-1:0] read_pipe[CAP_RD_LATENCY];
  logic [CAP_RD_LATENCY-1:0] read_valid = '0;

  function automatic logic [OBS_WORD_W-1:0] read_word(cap_mem_e mem, logic [CAP_ADDR_W-1:0] addr);
    logic [OBS_WORD_W-1:0] word = '0;
    for (int s = 0; s < CAP_WORD_SAMPLES; s++) begin
      if (mem == CAP_MEM_REF) word[s*32+:32] = ref_mem[addr*8+s];
      else word[s*36+:36] = play_mem[mem-1][addr*8+s];
    end
    return word;
  endfunction

  always_comb begin
    play_rsp = '0;
    play_rsp.gnt = rst_n && play_req.req && slot == 2'd0;
    play_rsp.rvalid = read_valid[CAP_RD_LATENCY-1];
    play_rsp.rdata = read_pipe[CAP_RD_LATENCY-1];
    pass_rsp = '0;
    pass_rsp.gnt = rst_n && pass_req.req && slot == 2'd2;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
      read_valid <= '0;
    end else begin
      slot <= slot + 1'b1;
      read_valid <= {read_valid[CAP_RD_LATENCY-2:0], play_rsp.gnt};
      read_pipe[0] <= read_word(play_req.mem, play_req.addr);
      for (int k = 1; k < CAP_RD_LATENCY; k++) read_pipe[k] <= read_pipe[k-1];
      if (play_rsp.gnt) begin
        if (play_req.we) fail("playback client wrote");
        if (play_req.mem > CAP_MEM_PLAY1) fail("playback read a non-playback memory");
        for (int s = 0; s < CAP_WORD_SAMPLES; s++) begin
          if (play_req.mem == CAP_MEM_REF)
            shadow[0][play_req.addr*8+s] <= {4'b0, ref_mem[play_req.addr*8+s]};
          else
            shadow[play_req.mem][play_req.addr*8+s] <= play_mem[play_req.mem-1][play_req.addr*8+s];
        end
      end
      if (pass_rsp.gnt) begin
        if (!pass_req.we) fail("pass client read");
        if (pass_req.mem != CAP_MEM_PLAY0 && pass_req.mem != CAP_MEM_PLAY1)
          fail("pass wrote outside PLAY");
        else begin
          write_grants++;
          write_count[pass_req.mem-1][pass_req.addr]++;
          for (int s = 0; s < CAP_WORD_SAMPLES; s++) begin
            play_mem[pass_req.mem-1][pass_req.addr*8+s] <= pass_req.wdata[s*36+:36];
          end
        end
      end
    end
  end

  // per-pass data
  logic [35:0] obs_data[CAP_MAX_N];
  logic [3:0] use_data[CAP_MAX_N];
  logic [35:0] exp_data[CAP_MAX_N];
  logic [15:0] tol_data[CAP_MAX_N];
  logic [35:0] pre_data[CAP_MAX_N];
  int stream_n = 1024;
  int runs = 0;

  function automatic adapt_sample_t upper18(logic [35:0] value);
    return adapt_sample_t'(value[35:18]);
  endfunction

  function automatic adapt_sample_t lower18(logic [35:0] value);
    return adapt_sample_t'(value[17:0]);
  endfunction

  // conditioned read stream, which can be muted, or cut short as if stopped with the pass
  logic stream_mute = 1'b0;
  logic stream_kill = 1'b0;
  logic kill_mode = 1'b0;
  logic stream_active = 1'b0;
  int   stream_pairs = 0;

  // the kill is taken on the clock edge that samples the abort
  always @(posedge clk) begin
    if (abort && kill_mode) stream_kill = 1'b1;
  end

  initial begin
    forever begin
      @(negedge clk);
      stream_kill = 1'b0;
      if (rst_n && cond_start && !stream_mute) begin
        runs++;
        stream_active = 1'b1;
        stream_pairs  = 0;
        if (cond_log2_n != pass_log2_n || cond_mode != pass_mode || cond_play_buffer != pass_src)
          fail("read stream parameters differ from the pass");
        for (
            int wait_clock = 0;
            wait_clock < COND_LATENCY + stream_extra && !stream_kill;
            wait_clock++
        )
        @(negedge clk);
        for (int p = 0; p < stream_n / 2 && rst_n && !stream_kill; p++) begin
          cond.valid <= 1'b1;
          cond.first <= p == 0;
          cond.last <= p == stream_n / 2 - 1;
          cond.index <= CAP_INDEX_W'(2 * p);
          cond.use_sample <= {use_data[2*p+1][0], use_data[2*p][0]};
          for (int lane = 0; lane < 2; lane++) begin
            cond.ref_pair[lane].i <= adapt_sample_t'(signed'(ref_mem[2*p+lane][31:16])) <<< 1;
            cond.ref_pair[lane].q <= adapt_sample_t'(signed'(ref_mem[2*p+lane][15:0])) <<< 1;
            cond.play_pair[lane].i <= pass_src == CAP_MEM_REF ? '0 : upper18(
                play_mem[pass_src-1][2*p+lane]
            );
            cond.play_pair[lane].q <= pass_src == CAP_MEM_REF ? '0 : lower18(
                play_mem[pass_src-1][2*p+lane]
            );
            cond.obs_pair[lane].i <= upper18(obs_data[2*p+lane]);
            cond.obs_pair[lane].q <= lower18(obs_data[2*p+lane]);
          end
          stream_pairs++;
          @(negedge clk);
          if (!rst_n) cond <= '0;
        end
        cond <= '0;
        stream_active = 1'b0;
      end
    end
  end

  // playback monitor
  int play_n = 1024;
  logic expect_active = 1'b0;
  int started_at = 0;
  logic play_seen = 1'b0;
  logic [CAP_INDEX_W-1:0] last_index;
  cap_mem_e last_buffer;
  cap_mem_e expect_buffer;
  logic switch_armed = 1'b0;
  cap_mem_e switch_target;
  int switch_deadline = 0;
  int switches = 0;
  int arms = 0;
  int switch_latency_max = 0;
  int switch_armed_at = 0;
  longint play_pairs = 0;
  int cycle = 0;

  function automatic sample_t to_actuator(cap_mem_e mem, logic [35:0] raw, bit upper);
    logic signed [18:0] rounded;
    if (mem == CAP_MEM_REF) return upper ? sample_t'(raw[31:16]) : sample_t'(raw[15:0]);
    rounded = ((upper ? 19'(upper18(raw)) : 19'(lower18(raw))) + 19'sd1) >>> 1;
    if (rounded > 19'sd32767) return 16'sd32767;
    if (rounded < -19'sd32768) return -16'sd32768;
    return sample_t'(rounded);
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (!rst_n || play_stop || abort) begin
      expect_active <= 1'b0;
      play_seen <= 1'b0;
      switch_armed <= 1'b0;
      if (!rst_n && play.valid) fail("playback valid in reset");
      if (rst_n && abort && (play.valid || play_active)) fail("playback still running after abort");
    end else if (play_start) begin
      expect_active <= 1'b1;
      expect_buffer <= play_source;
      play_n = 1 << play_log2_n;
      play_seen <= 1'b0;
      switch_armed <= 1'b0;
      started_at = cycle;
    end else if (expect_active) begin
      if (!play_seen) begin
        if (play.valid) begin
          play_seen <= 1'b1;
          if (play_index != '0) fail("playback did not start at index 0");
          if (!play_new) fail("no new pulse at playback start");
          if (play_buffer != expect_buffer) fail("playback started on the wrong memory");
          if (cycle - started_at > START_LIMIT) fail("playback started late");
        end else if (cycle - started_at == START_LIMIT + 1) begin
          fail("playback did not start");
        end
      end else if (!play.valid) begin
        fail($sformatf("playback gap at index %0d", last_index));
      end
      if (play.valid) begin
        play_pairs++;
        last_index  <= play_index;
        last_buffer <= play_buffer;
        if (play_seen) begin
          if (play_index != CAP_INDEX_W'((int'(last_index) + 2) % play_n))
            fail($sformatf("index %0d follows %0d", play_index, last_index));
          if (play_buffer != last_buffer) begin
            if (!switch_armed || play_buffer != switch_target) fail("buffer switch not asked for");
            if (play_index[2:0] != '0) fail("buffer switch inside a word");
            if (!play_new) fail("no new pulse at the buffer switch");
            switches++;
            if (cycle - switch_armed_at > switch_latency_max)
              switch_latency_max = cycle - switch_armed_at;
            switch_armed  <= 1'b0;
            expect_buffer <= play_buffer;
          end else if (play_new) begin
            fail("new pulse without a new buffer");
          end
        end
        if (play.first != (play_index == '0)) fail("first flag wrong");
        for (int lane = 0; lane < 2; lane++) begin
          if (play.pair[lane].i != to_actuator(
                  play_buffer, shadow[play_buffer][int'(play_index)+lane], 1'b1
              ) || play.pair[lane].q != to_actuator(
                  play_buffer, shadow[play_buffer][int'(play_index)+lane], 1'b0
              ))
            fail($sformatf("playback pair at index %0d differs from memory", play_index));
        end
      end
      if (pass_done && pass_kind == PASS_UPDATE && expect_buffer == pass_src && pass_dst != pass_src) begin
        switch_armed <= 1'b1;
        arms++;
        switch_target <= pass_dst;
        switch_armed_at = cycle;
        switch_deadline = cycle + SWITCH_LIMIT;
      end else if (switch_armed && cycle > switch_deadline) begin
        fail("buffer switch late");
        switch_armed <= 1'b0;
      end
    end else if (play.valid) begin
      fail("playback valid while stopped");
    end
  end

  // playback request after an abort
  int play_request_max = 0;
  int request_age = 0;
  bit request_watch = 1'b0;

  always @(negedge clk) begin
    if (rst_n && abort) begin
      request_watch = 1'b1;
      request_age   = 0;
    end
    if (request_watch) begin
      request_age++;
      if (!rst_n || play_start) begin
        request_watch = 1'b0;
      end else if (!play_req.req) begin
        if (request_age > play_request_max) play_request_max = request_age;
        request_watch = 1'b0;
      end else if (request_age > PLAY_REQUEST_LIMIT) begin
        fail("playback read request held too long after abort");
        request_watch = 1'b0;
      end
    end
  end

  // watchdog
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("FAIL ilc_unit: watchdog after %0d clocks", WATCHDOG_CLOCKS);
    $fatal(1);
  end

  task automatic start_playback(cap_mem_e source, int log2_n, bit immediate);
    if (!immediate) @(negedge clk);
    play_start  <= 1'b1;
    play_source <= source;
    play_log2_n <= 4'(log2_n);
    fork
      begin
        @(negedge clk);
        play_start <= 1'b0;
      end
    join_none
  endtask

  task automatic stop_playback();
    @(negedge clk);
    play_stop <= 1'b1;
    @(negedge clk);
    play_stop <= 1'b0;
  endtask

  // pass checks
  int gain_worst = 0;
  int clipped = 0;
  int exact_samples = 0;
  int passes_run = 0;
  int reruns = 0;
  int overhead_max = 0;
  int last_step = 0;
  int last_halvings = 0;
  int stream_extra = 0;
  int auto_passes = 0;
  int diverged_passes = 0;

  task automatic load_pass(int index, int fields[FIELDS], string dir);
    string prefix;
    int n;
    n = 1 << fields[4];
    prefix = $sformatf("%s/pass%0d", dir, index);
    $readmemh({prefix, "_obs.hex"}, obs_data);
    $readmemh({prefix, "_use.hex"}, use_data);
    $readmemh({prefix, "_exp.hex"}, exp_data);
    $readmemh({prefix, "_tol.hex"}, tol_data);
    if (fields[13] != 0) begin
      $readmemh({prefix, "_pre.hex"}, pre_data);
      for (int k = 0; k < n; k++) play_mem[fields[2]-1][k] = pre_data[k];
    end
    for (int b = 0; b < 2; b++) for (int w = 0; w < CAP_WORDS; w++) write_count[b][w] = 0;
    stream_n = n;
    runs = 0;
  endtask

  // drives the start on the current clock when immediate, else on the next one
  task automatic start_pass(int fields[FIELDS], bit immediate);
    if (!immediate) @(negedge clk);
    pass_start <= 1'b1;
    pass_kind <= ilc_pass_e'(fields[0]);
    pass_iteration <= ILC_ITER_W'(fields[1]);
    pass_src <= cap_mem_e'(fields[2]);
    pass_dst <= cap_mem_e'(fields[3]);
    pass_log2_n <= 4'(fields[4]);
    pass_mode <= cap_mode_e'(fields[5]);
    cfg.gain_law <= fields[6][0];
    cfg.auto_step <= fields[22][0];
    align.step <= STEP_W'(fields[26]);
    cfg.beta <= STEP_W'(fields[8]);
    cfg.rho <= STEP_W'(fields[9]);
    cfg.init_gain <= STEP_W'(fields[10]);
    cfg.amp_threshold <= MAG_W'(fields[11]);
    cfg.pa_max <= MAG_W'(fields[12]);
    loop_jmax <= loop_gain_t'(fields[27]);
    @(negedge clk);
    pass_start <= 1'b0;
    cfg <= '0;
    align <= '0;
    // a Jmax that would flip the decision, to show it is taken on the start clock only
    loop_jmax <= loop_gain_t'(fields[28]);
  endtask

  task automatic pulse_gains(int low, int high);
    gains_valid <= 1'b1;
    jmin <= loop_gain_t'(low);
    jmax <= loop_gain_t'(high);
    @(negedge clk);
    gains_valid <= 1'b0;
    jmin <= '0;
    jmax <= '0;
  endtask

  task automatic run_pass(int index, int fields[FIELDS], string dir, bit immediate);
    int kind, iteration, src, dst, log2_n, expect_fail, expect_halvings;
    int expect_step, expect_err, expect_ref, check, limit;
    int n, clocks;
    bit finished;

    kind = fields[0];
    iteration = fields[1];
    src = fields[2];
    dst = fields[3];
    log2_n = fields[4];
    expect_fail = fields[14];
    expect_halvings = fields[15];
    expect_step = fields[16];
    expect_err = fields[17];
    expect_ref = fields[18];
    check = fields[19];
    limit = fields[20];
    n = 1 << log2_n;

    // passes other than update keep the halvings, init and NMSE passes keep the step
    if (kind != int'(PASS_UPDATE)) expect_halvings = last_halvings;
    if (kind == int'(PASS_INIT) || kind == int'(PASS_NMSE)) expect_step = last_step;

    load_pass(index, fields, dir);
    if (fields[22] != 0) auto_passes++;
    if (fields[23] != 0) begin
      if (!immediate) @(negedge clk);
      cfg.init_gain <= STEP_W'(fields[10]);
      pulse_gains(fields[24], fields[25]);
      immediate = 1'b1;
    end
    start_pass(fields, immediate);

    finished = 1'b0;
    clocks   = 0;
    while (!finished) begin
      @(negedge clk);
      clocks++;
      if (pass_done || pass_fail) finished = 1'b1;
      if (clocks > 4 * n + 2000) begin
        fail($sformatf("pass %0d did not finish", index));
        finished = 1'b1;
      end
    end
    passes_run++;
    if (kind == int'(PASS_UPDATE) || kind == int'(PASS_TRACK)) last_step = fields[16];
    if (kind == int'(PASS_UPDATE)) last_halvings = fields[15];
    if (runs > 1) reruns += runs - 1;
    // a start just after the gain extremes waits for the step, so it is left out of the overhead
    if (runs > 0 && fields[23] == 0 && (clocks - runs * (n / 2 + COND_LATENCY + stream_extra)) / runs > overhead_max)
      overhead_max = (clocks - runs * (n / 2 + COND_LATENCY + stream_extra)) / runs;

    if (pass_fail != (expect_fail != 0)) fail($sformatf("pass %0d fail is %0d", index, pass_fail));
    if (pass_fail && pass_err != ERR_DIVERGED)
      fail($sformatf("pass %0d error code %0d", index, pass_err));
    if (pass_fail) diverged_passes++;
    if (int'(halvings) != expect_halvings)
      fail($sformatf("pass %0d halvings %0d, expected %0d", index, halvings, expect_halvings));
    if (int'(step_used) != expect_step)
      fail($sformatf("pass %0d step %0d, expected %0d", index, step_used, expect_step));
    if (err_norm != fp32_t'(expect_err))
      fail($sformatf("pass %0d error norm %h, expected %h", index, err_norm, expect_err));
    if (ref_norm != fp32_t'(expect_ref))
      fail($sformatf("pass %0d reference norm %h, expected %h", index, ref_norm, expect_ref));
    if (runs != fields[21]) fail($sformatf("pass %0d ran %0d times", index, runs));

    // one write per word and run
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < CAP_WORDS; w++) begin
        int expected;
        expected = (kind != int'(PASS_NMSE) && b == dst - 1 && w < n / 8) ? runs : 0;
        if (write_count[b][w] != expected)
          fail($sformatf(
               "pass %0d wrote word %0d of PLAY%0d %0d times", index, w, b, write_count[b][w]));
      end
    end

    if (check != 0) begin
      for (int k = 0; k < n; k++) begin
        int got_i, got_q, want_i, want_q, tol, diff;
        got_i = int'(upper18(play_mem[dst-1][k]));
        got_q = int'(lower18(play_mem[dst-1][k]));
        want_i = int'(upper18(exp_data[k]));
        want_q = int'(lower18(exp_data[k]));
        tol = int'(tol_data[k]);
        diff = got_i > want_i ? got_i - want_i : want_i - got_i;
        if (got_q - want_q > diff) diff = got_q - want_q;
        if (want_q - got_q > diff) diff = want_q - got_q;
        if (diff > tol)
          fail($sformatf(
               "pass %0d sample %0d is (%0d, %0d), expected (%0d, %0d) within %0d",
               index,
               k,
               got_i,
               got_q,
               want_i,
               want_q,
               tol
               ));
        if (tol != 0 && diff > gain_worst && tol <= GAIN_TOLERANCE) gain_worst = diff;
        if (tol == 0) exact_samples++;
        if (kind == int'(PASS_INIT) || kind == int'(PASS_UPDATE)) begin
          if (longint'(got_i) * got_i + longint'(got_q) * got_q > longint'(limit) * limit)
            fail($sformatf("pass %0d sample %0d above the clip limit", index, k));
          if (longint'(got_i) * got_i + longint'(got_q) * got_q > longint'(limit - limit / 64) * (limit - limit / 64))
            clipped++;
        end
      end
    end
    $display("pass %0d kind %0d iteration %0d: %s, runs %0d, halvings %0d, step %0d, norms %h %h",
             index, kind, iteration, pass_fail ? "failed" : "done", runs, halvings, step_used,
             err_norm, ref_norm);
  endtask

  // automatic step against the model
  int gain_checks = 0;
  int auto_latency_max = 0;

  task automatic check_gains(int low, int high, int init_gain, int expected);
    int clocks;
    cfg.init_gain <= STEP_W'(init_gain);
    pulse_gains(low, high);
    clocks = 1;
    while (!auto_step_valid && clocks <= AUTO_STEP_CLOCKS + 10) begin
      @(negedge clk);
      clocks++;
    end
    if (!auto_step_valid) begin
      fail($sformatf("no automatic step for Jmin %0d, Jmax %0d, init gain %0d", low, high, init_gain));
    end else begin
      gain_checks++;
      if (clocks > auto_latency_max) auto_latency_max = clocks;
      if (clocks != AUTO_STEP_CLOCKS)
        fail($sformatf("automatic step %0d clocks after the gains, expected %0d", clocks,
                       AUTO_STEP_CLOCKS));
      if (int'(auto_step) != expected)
        fail($sformatf(
             "automatic step %0d for Jmin %0d, Jmax %0d, init gain %0d, expected %0d",
             auto_step,
             low,
             high,
             init_gain,
             expected
             ));
    end
    @(negedge clk);
    if (auto_step_valid) fail("automatic step valid for more than one clock");
  endtask

  task automatic gain_tests(string dir);
    int handle, count, code, low, high, init_gain, expected, pulses;
    int last_low, last_high, last_init_gain, last_expected;
    handle = $fopen({dir, "/gains.txt"}, "r");
    if (handle == 0) begin
      $display("FAIL ilc_unit: cannot open %s/gains.txt", dir);
      $fatal(1);
    end
    code = $fscanf(handle, "%d", count);
    for (int row = 0; row < count; row++) begin
      code = $fscanf(handle, "%d %d %d %d", low, high, init_gain, expected);
      if (code != 4) begin
        $display("FAIL ilc_unit: gains.txt row %0d is short", row);
        $fatal(1);
      end
      check_gains(low, high, init_gain, expected);
      last_low = low;
      last_high = high;
      last_init_gain = init_gain;
      last_expected = expected;
    end
    $fclose(handle);

    // a second pair while the first is divided publishes the second only, with
    // the init gain of its own clock
    cfg.init_gain <= STEP_W'(8192);
    pulse_gains(4096, 4096);
    repeat (5) @(negedge clk);
    pulses = 0;
    cfg.init_gain <= STEP_W'(last_init_gain);
    pulse_gains(last_low, last_high);
    cfg.init_gain <= STEP_W'(8192);
    repeat (3 * AUTO_STEP_CLOCKS) begin
      if (auto_step_valid) begin
        pulses++;
        if (int'(auto_step) != last_expected) fail("automatic step kept the older gains");
      end
      @(negedge clk);
    end
    if (pulses != 1) fail($sformatf("%0d automatic step pulses for two gain pairs", pulses));

    // an abort drops a division in progress
    pulse_gains(4096, 4096);
    repeat (5) @(negedge clk);
    abort <= 1'b1;
    @(negedge clk);
    abort <= 1'b0;
    repeat (2 * AUTO_STEP_CLOCKS) begin
      if (auto_step_valid) fail("automatic step published after an abort");
      @(negedge clk);
    end
  endtask

  // the reported norms and step change only on the clock a pass ends
  fp32_t seen_err_norm = '0;
  fp32_t seen_ref_norm = '0;
  logic [STEP_W-1:0] seen_step = '0;

  always @(negedge clk) begin
    if (rst_n && (err_norm != seen_err_norm || ref_norm != seen_ref_norm || step_used != seen_step)
        && !pass_done && !pass_fail)
      fail("norms or step changed without a pass end");
    seen_err_norm = err_norm;
    seen_ref_norm = ref_norm;
    seen_step = step_used;
  end

  // abort at a chosen point of a pass, then a new start
  string state_names[STATES] = '{"idle", "prep", "start", "stream", "check", "drain"};
  string trigger_names[TRIGGERS] = '{
      "random",
      "prep",
      "start",
      "stream wait",
      "mid-stream",
      "held write",
      "check"
  };
  int aborts_in_state[STATES];
  int aborts = 0;
  int play_aborts = 0;
  int pass_abort_max = 0;
  int stray_pairs = 0;
  int drains = 0;

  function automatic bit trigger_hit(int trigger, int delay, int clocks);
    case (trigger)
      0: return clocks >= delay;
      1: return int'(u_dut.u_pass.state_r) == 1;
      2: return int'(u_dut.u_pass.state_r) == 2;
      3: return int'(u_dut.u_pass.state_r) == 3 && stream_pairs == 0 && clocks >= delay % 6;
      4: return int'(u_dut.u_pass.state_r) == 3 && stream_pairs >= delay;
      5:
      return int'(u_dut.u_pass.state_r) == 3 && pass_req.req && !pass_rsp.gnt && stream_pairs >= delay;
      default: return int'(u_dut.u_pass.state_r) == 4;
    endcase
  endfunction

  task automatic abort_now(bit kill, bit restart_play, cap_mem_e source);
    fp32_t err_before, ref_before;
    err_e code_before;
    logic [STEP_W-1:0] step_before;
    int grants_before, clocks;
    bit busy_seen_low;

    err_before  = err_norm;
    ref_before  = ref_norm;
    code_before = pass_err;
    step_before = step_used;
    aborts_in_state[int'(u_dut.u_pass.state_r)]++;
    aborts++;
    if (play_active) play_aborts++;

    kill_mode = kill;
    abort <= 1'b1;
    @(negedge clk);
    abort <= 1'b0;
    kill_mode = 1'b0;
    grants_before = write_grants;
    if (int'(u_dut.u_pass.state_r) == 5) drains++;
    if (restart_play) start_playback(source, 10, 1'b1);

    clocks = 1;
    busy_seen_low = 1'b0;
    while (!busy_seen_low) begin
      if (pass_done) fail("pass done after abort");
      if (pass_fail) fail("pass fail after abort");
      if (!pass_busy) begin
        busy_seen_low = 1'b1;
        if (clocks > pass_abort_max) pass_abort_max = clocks;
        if (clocks > PASS_ABORT_LIMIT)
          fail($sformatf("pass busy for %0d clocks after abort", clocks));
        if (write_grants - grants_before > 1)
          fail($sformatf("%0d writes after abort", write_grants - grants_before));
        if (pass_req.req) fail("write request left behind by an abort");
      end else if (clocks > 64) begin
        fail("abort did not end the pass");
        busy_seen_low = 1'b1;
      end else begin
        @(negedge clk);
        clocks++;
      end
    end
    if (err_norm != err_before || ref_norm != ref_before || pass_err != code_before || step_used != step_before)
      fail("abort changed the reported results");
    last_halvings = 0;
  endtask

  // waits until the stream of the aborted pass has gone, checking that the idle engine ignores it
  task automatic wait_stream_gone();
    int grants_before;
    grants_before = write_grants;
    @(negedge clk);
    while (stream_active) begin
      if (cond.valid) stray_pairs++;
      if (pass_busy || pass_done || pass_fail)
        fail("engine reacted to the stream of an aborted pass");
      @(negedge clk);
    end
    if (write_grants != grants_before) fail("write after the abort had ended");
  endtask

  // The stream latency is varied over one slot cycle because a write request
  // is held only when its word completes away from the write slot.
  task automatic abort_trial(int row, int fields[FIELDS], string dir, int trigger, int delay,
                             bit kill, bit restart_play);
    int clocks;
    bit hit;
    cap_mem_e source;

    hit = 1'b0;
    for (int attempt = 0; attempt < CAP_SLOTS && !hit; attempt++) begin
      stream_extra = (delay + attempt) % CAP_SLOTS;
      load_pass(row, fields, dir);
      start_pass(fields, 1'b0);
      clocks = 0;
      while (!hit && !pass_done && !pass_fail && clocks <= 8 * stream_n + 2000) begin
        hit = trigger_hit(trigger, delay, clocks);
        if (!hit) begin
          @(negedge clk);
          clocks++;
        end
      end
      if (!hit) begin
        while (pass_busy) @(negedge clk);
        if (fields[0] == int'(PASS_UPDATE) || fields[0] == int'(PASS_TRACK)) last_step = fields[16];
        if (fields[0] == int'(PASS_UPDATE)) last_halvings = fields[15];
        repeat (PASS_GAP) @(negedge clk);
      end
    end
    if (!hit) begin
      fail($sformatf("trigger %s of row %0d never came", trigger_names[trigger], row));
    end else begin
      // playback restarted on the first clock after the abort, or with the next pass
      source = cap_mem_e'($urandom_range(0, 2));
      abort_now(kill, restart_play, source);
      if (!kill) wait_stream_gone();
      if (!restart_play) start_playback(source, 10, 1'b1);
    end
    stream_extra = 0;
    run_pass(row, fields, dir, 1'b1);
  endtask

  task automatic abort_tests(string dir, int table_rows[MAX_ROWS][FIELDS], int abort_rows[4]);
    int row;
    void'($urandom(ABORT_SEED));
    for (int kind = 0; kind < 4; kind++) begin
      row = abort_rows[kind];
      for (int trigger = 0; trigger < TRIGGERS; trigger++) begin
        int delay;
        // an NMSE pass never writes, so its held-write trigger becomes a random one
        int use_trigger;
        use_trigger = trigger == 5 && kind == int'(PASS_NMSE) ? 0 : trigger;
        delay = use_trigger == 0 ? $urandom_range(
            1, (1 << table_rows[row][4]) / 2 + COND_LATENCY + 60) : $urandom_range(0, 200);
        abort_trial(row, table_rows[row], dir, use_trigger, delay, 1'($urandom_range(0, 1)),
                    1'($urandom_range(0, 1)));
        repeat ($urandom_range(0, 40)) @(negedge clk);
      end
    end

    // playback alone
    for (int trial = 0; trial < 4; trial++) begin
      repeat ($urandom_range(1, 300)) @(negedge clk);
      abort_now(1'b1, 1'b1, cap_mem_e'(trial % 3));
    end
  endtask

  // A row with an abort run is stopped mid-stream in its first or second run
  // and then run in full. The playback restarts on the source, as after an abort.
  int interplay_aborts = 0;

  task automatic abort_then_run(int row, int fields[FIELDS], string dir);
    int clocks;
    bit hit;
    load_pass(row, fields, dir);
    start_pass(fields, 1'b0);
    clocks = 0;
    hit = 1'b0;
    while (!hit && !pass_done && !pass_fail && clocks <= 4 * stream_n + 2000) begin
      hit = runs == fields[29] && int'(u_dut.u_pass.state_r) == 3 && stream_pairs >= 64;
      if (!hit) begin
        @(negedge clk);
        clocks++;
      end
    end
    if (!hit) begin
      fail($sformatf("run %0d of pass %0d never reached mid-stream", fields[29], row));
      while (pass_busy) @(negedge clk);
    end else begin
      abort_now(1'b1, 1'b1, cap_mem_e'(fields[2]));
      interplay_aborts++;
    end
    repeat (PASS_GAP) @(negedge clk);
    run_pass(row, fields, dir, 1'b0);
  endtask

  // a stream that never starts
  int timeouts = 0;

  task automatic timeout_trial(int row, int fields[FIELDS], string dir);
    int clocks, grants_before;
    fp32_t err_before;
    err_before = err_norm;
    load_pass(row, fields, dir);
    grants_before = write_grants;
    stream_mute   = 1'b1;
    start_pass(fields, 1'b0);
    while (!cond_start) @(negedge clk);
    clocks = 0;
    while (!pass_fail && !pass_done && clocks < 4 * STREAM_TIMEOUT_CLOCKS) begin
      @(negedge clk);
      clocks++;
    end
    stream_mute = 1'b0;
    if (!pass_fail) fail("no watchdog failure without a stream");
    else begin
      timeouts++;
      if (clocks != STREAM_TIMEOUT_CLOCKS)
        fail($sformatf(
             "watchdog failure %0d clocks after the stream start, expected %0d",
             clocks,
             STREAM_TIMEOUT_CLOCKS
             ));
      if (pass_err != ERR_CAP_WATCHDOG) fail($sformatf("watchdog error code %0d", pass_err));
      if (pass_busy) fail("pass busy with its watchdog failure");
      if (write_grants != grants_before) fail("write without a stream");
      if (err_norm != err_before) fail("watchdog failure changed the error norm");
    end
    run_pass(row, fields, dir, 1'b1);
  endtask

  // sequence
  initial begin
    string dir;
    int handle, count, code;
    int fields[FIELDS];
    int table_rows[MAX_ROWS][FIELDS];
    int abort_rows[4];

    if (!$value$plusargs("cases=%s", dir)) begin
      $display("FAIL ilc_unit: no +cases=DIR");
      $fatal(1);
    end
    $readmemh({dir, "/ref.hex"}, ref_mem);
    for (int b = 0; b < 2; b++) for (int k = 0; k < CAP_MAX_N; k++) play_mem[b][k] = '0;
    handle = $fopen({dir, "/passes.txt"}, "r");
    if (handle == 0) begin
      $display("FAIL ilc_unit: cannot open %s/passes.txt", dir);
      $fatal(1);
    end
    code = $fscanf(handle, "%d", count);
    if (code != 1 || count > MAX_ROWS) begin
      $display("FAIL ilc_unit: passes.txt has no usable row count");
      $fatal(1);
    end
    for (int row = 0; row < count; row++) begin
      for (int f = 0; f < FIELDS; f++) begin
        code = $fscanf(handle, "%d", table_rows[row][f]);
        if (code != 1) begin
          $display("FAIL ilc_unit: passes.txt row %0d is short", row);
          $fatal(1);
        end
      end
    end
    $fclose(handle);
    handle = $fopen({dir, "/abort_rows.txt"}, "r");
    if (handle == 0) begin
      $display("FAIL ilc_unit: cannot open %s/abort_rows.txt", dir);
      $fatal(1);
    end
    for (int kind = 0; kind < 4; kind++) begin
      code = $fscanf(handle, "%d", abort_rows[kind]);
      if (code != 1 || table_rows[abort_rows[kind]][0] != kind) begin
        $display("FAIL ilc_unit: abort_rows.txt entry %0d is wrong", kind);
        $fatal(1);
      end
    end
    $fclose(handle);

    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    gain_tests(dir);

    // reference through the actuator, then u1, then the iterations
    start_playback(CAP_MEM_REF, 10, 1'b0);
    repeat (300) @(negedge clk);
    for (int row = 0; row < count; row++) begin
      fields = table_rows[row];
      if (fields[29] != 0) abort_then_run(row, fields, dir);
      else run_pass(row, fields, dir, 1'b0);
      repeat (PASS_GAP) @(negedge clk);
      if (row == 0) start_playback(CAP_MEM_PLAY0, 10, 1'b0);
      repeat (PASS_GAP) @(negedge clk);
    end

    abort_tests(dir, table_rows, abort_rows);
    for (int kind = 0; kind < 4; kind++) begin
      timeout_trial(abort_rows[kind], table_rows[abort_rows[kind]], dir);
      repeat (PASS_GAP) @(negedge clk);
    end

    // reset in mid-pass and mid-playback, then a start on the first clock after it
    fields   = table_rows[0];
    stream_n = 1024;
    @(negedge clk);
    pass_start <= 1'b1;
    pass_kind <= PASS_NMSE;
    pass_src <= CAP_MEM_PLAY0;
    pass_log2_n <= 4'd10;
    @(negedge clk);
    pass_start <= 1'b0;
    repeat (200) @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    if (pass_busy || play.valid || play_active) fail("reset did not stop the engine");
    @(negedge clk);
    rst_n <= 1'b1;
    last_step = 0;
    last_halvings = 0;
    start_playback(CAP_MEM_REF, 10, 1'b1);
    run_pass(0, fields, dir, 1'b1);
    repeat (PASS_GAP) @(negedge clk);
    stop_playback();
    repeat (PASS_GAP) @(negedge clk);

    for (int state = 1; state < STATES - 1; state++) begin
      $display("aborts in %s: %0d", state_names[state], aborts_in_state[state]);
      if (aborts_in_state[state] == 0) fail($sformatf("no abort in %s", state_names[state]));
    end
    if (drains == 0) fail("no abort left a write to drain");
    if (auto_passes < 3) fail($sformatf("only %0d automatic-step passes", auto_passes));
    if (interplay_aborts < 2) fail($sformatf("only %0d aborts inside an identification", interplay_aborts));
    if (play_pairs < 10000) fail($sformatf("only %0d playback pairs checked", play_pairs));
    if (switches != arms || arms == 0)
      fail($sformatf("%0d buffer switches for %0d completed update passes", switches, arms));
    if (errors == 0) begin
      $display(
          "ilc_unit abort: %0d aborts (%0d with playback), busy low within %0d clocks, playback request gone within %0d, %0d drained writes, %0d stray pairs ignored, %0d watchdog failures at %0d clocks, %0d automatic steps exact within %0d clocks, %0d automatic-step passes",
          aborts, play_aborts, pass_abort_max, play_request_max, drains, stray_pairs, timeouts,
          STREAM_TIMEOUT_CLOCKS, gain_checks, auto_latency_max, auto_passes);
      $display(
          "PASS ilc_unit: %0d passes (%0d reruns, %0d diverged), %0d exact samples, gain law within %0d LSB, %0d at the clip limit, %0d playback pairs, %0d switches within %0d clocks, pass overhead at most %0d clocks a run",
          passes_run, reruns, diverged_passes, exact_samples, gain_worst, clipped, play_pairs, switches,
          switch_latency_max, overhead_max);
      $finish;
    end else begin
      $display("FAIL ilc_unit: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
