module tb_observation;
  import ozk_pkg::*;

  localparam int CHAINS = 2;
  localparam int MAX_CLOCKS = 40000;
  localparam int MAX_PRELOAD = 3 * CAP_WORDS;
  localparam int STIM_W = 208;
  localparam int PRELOAD_W = 336;
  localparam int WATCHDOG_CLOCKS = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      $fflush();
      $fatal(1, "testbench watchdog at cycle %0d, capture busy %0d, stream busy %0d", cycle,
             cap_busy, cond_busy);
    end
  end

  // DUT
  cap_cfg_t cap_cfg;
  align_t align;
  orx_stream_t orx;
  tap_stream_t [CHAINS-1:0] tap;
  logic steer_req;
  logic [CHAIN_W-1:0] steer_chain;
  logic [CHAIN_W-1:0] orx_sel;
  logic steer_ready;
  logic [CAP_INDEX_W-1:0] play_index;
  logic play_valid;
  logic play_new;
  logic cap_start;
  logic cap_abort;
  cap_mode_e cap_mode;
  logic [3:0] cap_log2_n;
  logic [2:0] cap_log2_l;
  logic [CHAIN_W-1:0] cap_chain;
  logic cap_use_strobe;
  logic cap_busy;
  logic cap_done;
  logic cap_fail;
  err_e cap_err;
  reject_e cap_reason;
  logic [REJECT_REASONS-1:0][REJECT_COUNT_W-1:0] reject_count;
  logic obs_bank;
  orx_stream_t rep;
  logic [CAP_INDEX_W-1:0] rep_index;
  logic rep_first;
  logic rep_last;
  logic rep_decide;
  logic cond_start;
  cap_mem_e cond_play_buffer;
  logic [3:0] cond_log2_n;
  cap_mode_e cond_mode;
  logic [2:0] cond_log2_l;
  cond_stream_t cond;
  logic cond_busy;
  cap_req_t [CAP_CLIENTS-1:0] ext_req;
  cap_rsp_t [CAP_CLIENTS-1:0] ext_rsp;
  cap_req_t [CAP_CLIENTS-1:0] random_req;
  cap_req_t apb_req;
  logic random_on = 1'b0;
  logic apb_random = 1'b0;

  always_comb begin
    ext_req = random_req;
    if (!apb_random) begin
      ext_req[CLIENT_APB] = apb_req;
    end
  end
  logic [1:0] slot;
  logic align_start;
  search_window_t search_window;
  logic align_busy;
  logic align_done;
  logic align_fail;
  err_e align_err;
  align_update_t align_update;
  mag_t amp_threshold;
  logic gain_extremes_valid;
  loop_gain_t jmin;
  loop_gain_t jmax;
  int extremes_seen = 0;
  int search_delay = -1;
  int search_frac = -1;

  ozk_observation #(
      .CHAINS(CHAINS)
  ) dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cap_cfg            (cap_cfg),
      .i_align              (align),
      .i_orx                (orx),
      .i_tap                (tap),
      .i_steer_req          (steer_req),
      .i_steer_chain        (steer_chain),
      .o_orx_sel            (orx_sel),
      .o_steer_ready        (steer_ready),
      .i_play_index         (play_index),
      .i_play_valid         (play_valid),
      .i_play_new           (play_new),
      .i_cap_start          (cap_start),
      .i_cap_abort          (cap_abort),
      .i_cap_mode           (cap_mode),
      .i_cap_log2_n         (cap_log2_n),
      .i_cap_log2_l         (cap_log2_l),
      .i_cap_chain          (cap_chain),
      .i_cap_use_strobe     (cap_use_strobe),
      .o_cap_busy           (cap_busy),
      .o_cap_done           (cap_done),
      .o_cap_fail           (cap_fail),
      .o_cap_err            (cap_err),
      .o_cap_reason         (cap_reason),
      .o_reject_count       (reject_count),
      .o_obs_bank           (obs_bank),
      .o_rep                (rep),
      .o_rep_index          (rep_index),
      .o_rep_first          (rep_first),
      .o_rep_last           (rep_last),
      .o_rep_decide         (rep_decide),
      .i_align_start        (align_start),
      .i_search_window      (search_window),
      .o_align_busy         (align_busy),
      .o_align_done         (align_done),
      .o_align_fail         (align_fail),
      .o_align_err          (align_err),
      .o_align_update       (align_update),
      .i_amp_threshold      (amp_threshold),
      .o_gain_extremes_valid(gain_extremes_valid),
      .o_jmin               (jmin),
      .o_jmax               (jmax),
      .i_cond_start         (cond_start),
      .i_cond_play_buffer   (cond_play_buffer),
      .i_cond_log2_n        (cond_log2_n),
      .i_cond_mode          (cond_mode),
      .i_cond_log2_l        (cond_log2_l),
      .o_cond               (cond),
      .o_cond_busy          (cond_busy),
      .i_cap_play_req       (ext_req[CLIENT_PLAYBACK]),
      .o_cap_play_rsp       (ext_rsp[CLIENT_PLAYBACK]),
      .i_cap_pass_req       (ext_req[CLIENT_PASS_WR]),
      .o_cap_pass_rsp       (ext_rsp[CLIENT_PASS_WR]),
      .i_cap_apb_req        (ext_req[CLIENT_APB]),
      .o_cap_apb_rsp        (ext_rsp[CLIENT_APB]),
      .i_cap_corr_req       (ext_req[CLIENT_CORR]),
      .o_cap_corr_rsp       (ext_rsp[CLIENT_CORR]),
      .o_slot               (slot)
  );

  // test settings
  string dir;
  string test_name;
  int log2_n = 10;
  int log2_l = 0;
  int mode = 0;
  int clocks = 0;
  int cap_at = -1;
  int cond_at = -1;
  int preload_words = 0;
  int random_clocks = 0;
  int dump_words = 0;
  int abort_at = -1;
  int reject_at = -1;
  int align_at = -1;
  int again_clocks = 0;
  int again_at = -1;
  int again_mode = -1;
  int again_watchdog = 0;
  int again_chain = -1;
  int again_known = -1;

  logic [STIM_W-1:0] stim[MAX_CLOCKS];
  logic [PRELOAD_W-1:0] preload[MAX_PRELOAD];
  int grant_file;
  int event_file;
  int cond_file;
  int dump_file;

  // The unit has no outside reject input, so a slip reason is forced onto the
  // slip check's output from the marked clock to the next decision.
  int reject_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n || rep_decide) begin
      release dut.slip_reject;
    end else if (reject_cycle >= 0 && int'(cycle) + 1 == reject_cycle) begin
      force dut.slip_reject = 1'b1;
    end
  end

  // grant log of every client
  logic [CAP_CLIENTS-1:0] req_seen;

  always @(posedge clk) begin
    if (rst_n && grant_file != 0) begin
      for (int c = 0; c < CAP_CLIENTS; c++) begin
        if (dut.mem_req[c].req && !req_seen[c]) begin
          $fwrite(grant_file, "Q %0d %0d %0d\n", cycle, c, slot);
        end
        if (dut.mem_rsp[c].gnt) begin
          $fwrite(grant_file, "G %0d %0d %0d %0d %0d %0d %h\n", cycle, c, slot, dut.mem_req[c].mem,
                  dut.mem_req[c].we, dut.mem_req[c].addr,
                  dut.mem_req[c].we ? dut.mem_req[c].wdata : '0);
        end
        if (dut.mem_rsp[c].rvalid) begin
          $fwrite(grant_file, "R %0d %0d %h\n", cycle, c, dut.mem_rsp[c].rdata);
        end
        req_seen[c] <= dut.mem_req[c].req && !dut.mem_rsp[c].gnt;
      end
    end else begin
      req_seen <= '0;
    end
  end

  // capture and stream events
  logic busy_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && event_file != 0) begin
      if (cap_busy != busy_seen) begin
        $fwrite(event_file, "busy %0d %0d\n", cycle, cap_busy);
      end
      busy_seen <= cap_busy;
      if (rep.valid && !cap_busy) begin
        $fwrite(event_file, "rep_idle %0d\n", cycle);
      end
      if (cap_done) begin
        $fwrite(event_file, "done %0d %0d\n", cycle, obs_bank);
      end
      if (cap_fail) begin
        $fwrite(event_file, "fail %0d %0d %0d\n", cycle, cap_err, cap_reason);
      end
      if (rep_decide) begin
        $fwrite(event_file, "decide %0d %0d %0d %0d %0d\n", cycle, reject_count[0],
                reject_count[1], reject_count[2], reject_count[3]);
      end
      if (rep_first) begin
        $fwrite(event_file, "first %0d %0d\n", cycle, rep_index);
      end
      // slip sums as the decision takes them, C(-1), C(0), C(1) as real and imaginary, Ey, Ew
      if (rep_last) begin
        $fwrite(event_file, "sums %0d", cycle);
        for (int phase = 0; phase < 4; phase++) begin
          for (int part = 1; part >= 0; part--) begin
            $fwrite(event_file, " %h", dut.u_slip.acc[phase][part]);
          end
        end
        $fwrite(event_file, "\n");
      end
      if (cond.valid) begin
        $fwrite(cond_file, "%0d %0d %0d %0d %0d %h %h %h\n", cycle, cond.first, cond.last,
                cond.use_sample, cond.index, cond.ref_pair, cond.play_pair, cond.obs_pair);
      end
    end
  end

  // first estimate of the search, before the refinement
  always @(posedge clk) begin
    if (rst_n && dut.search_done) begin
      search_delay <= int'(dut.search_delay);
      search_frac  <= int'(dut.search_frac);
    end
    if (rst_n && event_file != 0 && (dut.search_done || dut.search_fail)) begin
      $fwrite(event_file, "search %0d\n", cycle);
    end
    if (rst_n && gain_extremes_valid) begin
      extremes_seen <= extremes_seen + 1;
      if (!align_done) $fatal(1, "gain extremes valid without alignment done");
    end
    if (rst_n && dut.o_align_busy && cond.valid) begin
      $fatal(1, "conditioned stream visible outside during the alignment");
    end
  end

  // random traffic on the outside clients
  localparam int EXTERNAL_CLIENTS = 4;
  localparam cap_client_e EXTERNAL[EXTERNAL_CLIENTS] = '{
      CLIENT_PLAYBACK,
      CLIENT_PASS_WR,
      CLIENT_APB,
      CLIENT_CORR
  };

  function automatic cap_req_t random_request(cap_client_e client);
    cap_req_t request;
    request = '0;
    request.req = 1'b1;
    request.addr = CAP_ADDR_W'($urandom);
    request.wdata = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    case (client)
      CLIENT_PLAYBACK: begin
        request.mem = cap_mem_e'($urandom_range(0, 2));
        request.we  = 1'b0;
      end
      CLIENT_PASS_WR: begin
        request.mem = cap_mem_e'($urandom_range(1, 2));
        request.we  = 1'b1;
      end
      default: begin
        request.mem = cap_mem_e'($urandom_range(0, 4));
        request.we  = 1'($urandom);
      end
    endcase
    if (request.mem == CAP_MEM_REF) begin
      request.wdata[OBS_WORD_W-1:REF_WORD_W] = '0;
    end else if (request.mem inside {CAP_MEM_PLAY0, CAP_MEM_PLAY1}) begin
      request.wdata[OBS_WORD_W-1:PLAY_WORD_W] = '0;
    end
    return request;
  endfunction

  for (genvar e = 0; e < EXTERNAL_CLIENTS; e++) begin : g_random
    always @(posedge clk) begin
      if (!random_on) begin
        if (!random_req[EXTERNAL[e]].req || ext_rsp[EXTERNAL[e]].gnt) begin
          random_req[EXTERNAL[e]] <= '0;
        end
      end else if (!random_req[EXTERNAL[e]].req || ext_rsp[EXTERNAL[e]].gnt) begin
        if ($urandom_range(0, 3) != 0) begin
          random_req[EXTERNAL[e]] <= random_request(EXTERNAL[e]);
        end else begin
          random_req[EXTERNAL[e]] <= '0;
        end
      end
    end
  end

  // APB client for preload and dump
  task automatic apb_access(input cap_mem_e mem, input logic [CAP_ADDR_W-1:0] addr, input logic we,
                            input logic [OBS_WORD_W-1:0] wdata,
                            output logic [OBS_WORD_W-1:0] rdata);
    apb_req <= '{req: 1'b1, we: we, mem: mem, addr: addr, wdata: wdata};
    do @(posedge clk); while (!ext_rsp[CLIENT_APB].gnt);
    // a write leaves the request to the next access, or to the caller, to clear
    if (!we) begin
      apb_req <= '0;
      do @(posedge clk); while (!ext_rsp[CLIENT_APB].rvalid);
      rdata = ext_rsp[CLIENT_APB].rdata;
    end
  endtask

  // stimulus, one line a clock: tap of the other chains, play valid, play new,
  // play index, ORx, tap of the captured chain
  task automatic drive(input int line);
    logic [STIM_W-1:0] word;
    word = stim[line];
    play_valid <= word[139];
    play_new <= word[138];
    play_index <= word[137:125];
    orx.valid <= word[124];
    orx.over <= word[123:122];
    orx.pair <= word[121:66];
    for (int c = 0; c < CHAINS; c++) begin
      if (c == int'(cap_chain)) begin
        tap[c].valid <= word[65];
        tap[c].slot  <= word[64];
        tap[c].pair  <= word[63:0];
      end else begin
        tap[c].valid <= word[205];
        tap[c].slot  <= word[204];
        tap[c].pair  <= word[203:140];
      end
    end
  endtask

  initial begin
    logic [OBS_WORD_W-1:0] rdata;
    int value;
    int base;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    void'($value$plusargs("log2_n=%d", log2_n));
    void'($value$plusargs("log2_l=%d", log2_l));
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("clocks=%d", clocks));
    void'($value$plusargs("cap_at=%d", cap_at));
    void'($value$plusargs("cond_at=%d", cond_at));
    void'($value$plusargs("preload=%d", preload_words));
    void'($value$plusargs("random=%d", random_clocks));
    void'($value$plusargs("dump=%d", dump_words));
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("reject_at=%d", reject_at));
    void'($value$plusargs("align_at=%d", align_at));
    void'($value$plusargs("again=%d", again_clocks));
    void'($value$plusargs("again_at=%d", again_at));
    void'($value$plusargs("again_mode=%d", again_mode));
    void'($value$plusargs("again_watchdog=%d", again_watchdog));
    void'($value$plusargs("again_chain=%d", again_chain));
    void'($value$plusargs("again_known=%d", again_known));

    cap_cfg = '0;
    align   = '0;
    if ($value$plusargs("settle=%d", value)) cap_cfg.settle = 16'(value);
    if ($value$plusargs("watchdog=%d", value)) cap_cfg.watchdog = 32'(value);
    if ($value$plusargs("limit=%d", value)) cap_cfg.reject_limit = 8'(value);
    if ($value$plusargs("blank=%d", value)) cap_cfg.blank_threshold = 32'(value);
    cap_cfg.slip_coherence = 16'h4000;
    if ($value$plusargs("coherence=%d", value)) cap_cfg.slip_coherence = 16'(value);
    if ($value$plusargs("known=%d", value)) align.known = value != 0;
    if ($value$plusargs("delay=%d", value)) align.delay = ALIGN_DELAY_W'(value);
    if ($value$plusargs("frac=%d", value)) align.frac = ALIGN_FRAC_W'(value);
    if ($value$plusargs("gain_i=%d", value)) align.gain_i = ALIGN_GAIN_W'(value);
    if ($value$plusargs("gain_q=%d", value)) align.gain_q = ALIGN_GAIN_W'(value);
    if ($value$plusargs("step=%d", value)) align.step = STEP_W'(value);
    amp_threshold = '0;
    if ($value$plusargs("amp_threshold=%d", value)) amp_threshold = MAG_W'(value);

    cap_chain = 1;
    if ($value$plusargs("chain=%d", value)) cap_chain = CHAIN_W'(value);
    cap_use_strobe = 1'b0;
    if ($value$plusargs("strobe=%d", value)) cap_use_strobe = value != 0;
    cond_play_buffer = CAP_MEM_PLAY1;
    cap_mode = cap_mode_e'(mode);
    cond_mode = cap_mode_e'(mode);
    cap_log2_n = 4'(log2_n);
    cap_log2_l = 3'(log2_l);
    cond_log2_n = 4'(log2_n);
    cond_log2_l = 3'(log2_l);

    orx = '0;
    tap = '0;
    play_valid = 1'b0;
    play_new = 1'b0;
    play_index = '0;
    steer_req = 1'b0;
    steer_chain = '0;
    cap_start = 1'b0;
    cap_abort = 1'b0;
    cond_start = 1'b0;
    align_start = 1'b0;
    search_window = '0;
    if ($value$plusargs("window_start=%d", value)) search_window.start = ALIGN_DELAY_W'(value);
    if ($value$plusargs("window_lags=%d", value)) search_window.lags = SEARCH_LAGS_W'(value);
    apb_req = '0;
    random_req = '0;

    grant_file = $fopen({dir, "/grants.txt"}, "w");
    event_file = $fopen({dir, "/events.txt"}, "w");
    cond_file = $fopen({dir, "/cond.txt"}, "w");
    if (clocks + again_clocks > 0) $readmemh({dir, "/stim.hex"}, stim, 0, clocks + again_clocks - 1);
    if (preload_words > 0) $readmemh({dir, "/preload.hex"}, preload, 0, preload_words - 1);

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // preload through the APB client
    for (int word = 0; word < preload_words; word++) begin
      apb_access(cap_mem_e'(preload[word][332:330]), preload[word][329:320], 1'b1,
                 preload[word][319:0], rdata);
    end
    apb_req <= '0;

    // random traffic on every outside client
    if (random_clocks > 0) begin
      @(posedge clk);
      random_on  <= 1'b1;
      apb_random <= 1'b1;
      repeat (random_clocks) @(posedge clk);
      random_on <= 1'b0;
      do @(posedge clk); while (random_req[CLIENT_APB].req);
      apb_random <= 1'b0;
      repeat (16) @(posedge clk);
    end

    // steer and settle
    steer_chain <= cap_chain;
    steer_req   <= 1'b1;
    @(posedge clk);
    steer_req <= 1'b0;
    do @(posedge clk); while (!steer_ready);

    // stimulus window
    $fwrite(event_file, "base %0d\n", cycle + 1);
    base = int'(cycle) + 1;
    if (reject_at >= 0) reject_cycle = base + reject_at;
    for (int line = 0; line < clocks; line++) begin
      drive(line);
      cap_start <= line == cap_at;
      cap_abort <= line == abort_at;
      @(posedge clk);
    end
    cap_start  <= 1'b0;
    cap_abort  <= 1'b0;
    play_valid <= 1'b0;
    orx.valid  <= 1'b0;
    do @(posedge clk); while (cap_busy);

    // alignment estimation
    if (align_at >= 0) begin
      repeat (align_at) @(posedge clk);
      $fwrite(event_file, "align_start %0d\n", cycle + 1);
      align_start <= 1'b1;
      @(posedge clk);
      align_start <= 1'b0;
      do @(posedge clk); while (!align_update.valid);
      $fwrite(event_file, "align %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
              cycle, align_done, align_fail, align_err, align_update.chain,
              align_update.value.known, align_update.value.delay, align_update.value.frac,
              align_update.value.gain_i, align_update.value.gain_q, align_update.value.step,
              gain_extremes_valid, jmin, jmax, search_delay, search_frac);
      @(posedge clk);
      if (align_busy) $fatal(1, "alignment still busy after its result");
      repeat (4) @(posedge clk);
      if (extremes_seen > 1) $fatal(1, "gain extremes valid for more than one clock");
      if (align_update.value.known) align = align_update.value;
    end

    // second capture, after the alignment or straight after the first
    if (again_clocks > 0) begin
      $fwrite(event_file, "again %0d\n", cycle + 1);
      if (again_mode >= 0) cap_mode = cap_mode_e'(again_mode);
      if (again_watchdog > 0) cap_cfg.watchdog = 32'(again_watchdog);
      if (again_chain >= 0) cap_chain = CHAIN_W'(again_chain);
      if (again_known >= 0) align.known = again_known != 0;
      for (int line = clocks; line < clocks + again_clocks; line++) begin
        drive(line);
        cap_start <= line == clocks + again_at;
        @(posedge clk);
      end
      cap_start  <= 1'b0;
      play_valid <= 1'b0;
      orx.valid  <= 1'b0;
      do @(posedge clk); while (cap_busy);
    end

    // conditioned read stream
    if (cond_at >= 0) begin
      repeat (cond_at) @(posedge clk);
      $fwrite(event_file, "cond_start %0d\n", cycle + 1);
      cond_start <= 1'b1;
      @(posedge clk);
      cond_start <= 1'b0;
      @(posedge clk);
      do @(posedge clk); while (cond_busy);
    end

    // memory dump
    dump_file = $fopen({dir, "/dump.txt"}, "w");
    for (int mem = 0; mem < 5; mem++) begin
      for (int word = 0; word < dump_words; word++) begin
        apb_access(cap_mem_e'(mem), CAP_ADDR_W'(word), 1'b0, '0, rdata);
        $fwrite(dump_file, "%0d %0d %h\n", mem, word, rdata);
      end
    end
    repeat (4) @(posedge clk);
    $fwrite(event_file, "end %0d %0d\n", cycle, obs_bank);
    $fclose(dump_file);
    $fclose(grant_file);
    $fclose(event_file);
    $fclose(cond_file);
    grant_file = 0;
    event_file = 0;
    $finish;
  end

endmodule
