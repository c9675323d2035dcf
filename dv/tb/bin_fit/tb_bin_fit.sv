`include "bin_fit_cases.vh"

module tb_bin_fit;
  import ozk_pkg::*;

  localparam int CHAINS = SMALL_CHAINS;
  localparam int WATCHDOG = 400000;
  localparam int JOB_LIMIT = 40000;
  localparam int BACKGROUND_WAIT_LIMIT = 11;
  localparam int ABORT_LIMIT = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL bin_fit_unit watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // unit under test
  logic start;
  logic abort;
  solve_mode_e mode;
  logic [CHAIN_W-1:0] chain;
  cap_mem_e play_buffer;
  logic [3:0] log2_n;
  logic bank;
  logic live_bank;
  mag_t amp_threshold;
  fp32_t mu;
  logic busy;
  logic done;
  logic fail;
  err_e err;
  logic [CORR_SAT_COUNT_W-1:0] sat_count;
  logic [CHAINS-1:0][1:0] slope_valid;
  cap_req_t cap_req;
  cap_rsp_t cap_rsp;
  logic lut_rd_req;
  logic lut_rd_bank;
  logic [NODE_W-1:0] lut_rd_node;
  logic lut_rd_gnt;
  lut_entry_t lut_rd_data;
  lut_write_t lut_wr;
  logic slope_rd;
  logic [CHAIN_W-1:0] slope_rd_chain;
  logic slope_rd_bank;
  logic [NODE_W-1:0] slope_rd_node;
  logic [BIN_SLOPE_W-1:0] slope_rd_data;
  logic slope_en;
  logic slope_we;
  logic [CHAIN_W-1:0] slope_chain;
  logic slope_bank;
  logic [NODE_W-1:0] slope_node;
  logic [BIN_SLOPE_W-1:0] slope_wdata;
  logic slope_complete;
  bank_status_t [CHAINS-1:0] bank_status;

  // the bank manager is not modelled, so no APB load ever opens
  assign bank_status = '0;

  ozk_bin_fit #(
      .CHAINS(CHAINS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_abort         (abort),
      .i_mode          (mode),
      .i_chain         (chain),
      .i_play_buffer   (play_buffer),
      .i_log2_n        (log2_n),
      .i_bank          (bank),
      .i_live_bank     (live_bank),
      .i_amp_threshold (amp_threshold),
      .i_mu            (mu),
      .o_busy          (busy),
      .o_done          (done),
      .o_fail          (fail),
      .o_err           (err),
      .o_sat_count     (sat_count),
      .o_cap_req       (cap_req),
      .i_cap_rsp       (cap_rsp),
      .o_lut_rd_req    (lut_rd_req),
      .o_lut_rd_bank   (lut_rd_bank),
      .o_lut_rd_node   (lut_rd_node),
      .i_lut_rd_gnt    (lut_rd_gnt),
      .i_lut_rd_data   (lut_rd_data),
      .o_lut_wr        (lut_wr),
      .i_slope_valid   (slope_valid),
      .o_slope_en      (slope_en),
      .o_slope_we      (slope_we),
      .o_slope_chain   (slope_chain),
      .o_slope_bank    (slope_bank),
      .o_slope_node    (slope_node),
      .o_slope_wdata   (slope_wdata),
      .o_slope_complete(slope_complete),
      .i_slope_rdata   (slope_rd_data)
  );

  ozk_bin_slope #(
      .CHAINS(CHAINS)
  ) u_slope (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_job_en      (slope_en),
      .i_job_we      (slope_we),
      .i_job_chain   (slope_chain),
      .i_job_bank    (slope_bank),
      .i_job_node    (slope_node),
      .i_job_wdata   (slope_wdata),
      .i_job_complete(slope_complete),
      .o_rdata       (slope_rd_data),
      .i_apb_rd      (slope_rd),
      .i_apb_wr      (1'b0),
      .i_apb_chain   (slope_rd_chain),
      .i_apb_bank    (slope_rd_bank),
      .i_apb_node    (slope_rd_node),
      .i_apb_wdata   ('0),
      .i_bank_status (bank_status),
      .i_discard     (1'b0),
      .i_config_clear(1'b0),
      .i_config_chain('0),
      .o_valid       (slope_valid)
  );

  // stimulus and expected values from the NumPy model
  logic [REF_WORD_W-1:0] fit_ref[CAP_WORDS];
  logic [PLAY_WORD_W-1:0] fit_play[CAP_WORDS];
  logic [REF_WORD_W-1:0] track_ref[CAP_WORDS];
  logic [PLAY_WORD_W-1:0] track_play[CAP_WORDS];
  logic [31:0] fit_lut[LUT_NODES];
  logic [15:0] fit_slope[LUT_NODES];
  logic [31:0] track_lut[LUT_NODES];
  logic [31:0] track_live[LUT_NODES];

  initial begin
    $readmemh("fit_ref.hex", fit_ref);
    $readmemh("fit_play.hex", fit_play);
    $readmemh("track_ref.hex", track_ref);
    $readmemh("track_play.hex", track_play);
    $readmemh("fit_lut.hex", fit_lut);
    $readmemh("fit_slope.hex", fit_slope);
    $readmemh("track_lut.hex", track_lut);
    $readmemh("track_live.hex", track_live);
  end

  // capture memory model, CLIENT_CORR in the shared slot 3
  logic [REF_WORD_W-1:0] ref_mem[CAP_WORDS];
  logic [PLAY_WORD_W-1:0] play_mem[2][CAP_WORDS];
  logic [1:0] slot;
  int denied;
  int wait_clocks;
  int worst_wait;
  int grants;
  logic [OBS_WORD_W-1:0] read_pipe[CAP_RD_LATENCY];
  logic [CAP_RD_LATENCY-1:0] read_valid;
  cap_req_t last_req;
  logic last_gnt;
  int reads[3][CAP_WORDS];
  logic competitor_r;
  int contention = 45;
  int starved;
  logic [OBS_WORD_W-1:0] noise_r;

  // other background clients take slot 3 at random, at most twice in a row
  always @(posedge clk) begin
    competitor_r <= ($urandom % 100) < contention;
    // an accumulation slot with no sample ready, counted to show the stalls
    if (u_dut.acc_accept && !u_dut.take && u_dut.taken_r != '0 && u_dut.taken_r < u_dut.samples_r)
      starved <= starved + 1;
    noise_r <= {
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
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
      denied <= 0;
      wait_clocks <= 0;
      read_valid <= '0;
    end else begin
      slot <= slot + 2'd1;
      read_valid <= {read_valid[CAP_RD_LATENCY-2:0], cap_rsp.gnt};
      for (int stage = 1; stage < CAP_RD_LATENCY; stage++) begin
        read_pipe[stage] <= read_pipe[stage-1];
      end
      if (cap_req.req) begin
        wait_clocks <= cap_rsp.gnt ? 0 : wait_clocks + 1;
        if (!cap_rsp.gnt && wait_clocks + 1 > worst_wait) worst_wait <= wait_clocks + 1;
      end
      if (slot == 2'(CAP_BACKGROUND_SLOT) && cap_req.req) begin
        denied <= cap_rsp.gnt ? 0 : denied + 1;
      end
      if (cap_rsp.gnt) begin
        grants <= grants + 1;
        case (cap_req.mem)
          CAP_MEM_REF: begin
            read_pipe[0] <= OBS_WORD_W'(ref_mem[cap_req.addr]);
            reads[0][cap_req.addr] <= reads[0][cap_req.addr] + 1;
          end
          CAP_MEM_PLAY0: begin
            read_pipe[0] <= OBS_WORD_W'(play_mem[0][cap_req.addr]);
            reads[1][cap_req.addr] <= reads[1][cap_req.addr] + 1;
          end
          CAP_MEM_PLAY1: begin
            read_pipe[0] <= OBS_WORD_W'(play_mem[1][cap_req.addr]);
            reads[2][cap_req.addr] <= reads[2][cap_req.addr] + 1;
          end
          default: begin
            $display("ERROR cycle %0d: read of memory %0d", cycle, cap_req.mem);
            errors <= errors + 1;
          end
        endcase
      end

      // the protocol: held until granted, reads only, a named buffer
      if (last_req.req && !last_gnt && cap_req != last_req) begin
        $display("ERROR cycle %0d: request changed before its grant", cycle);
        errors <= errors + 1;
      end
      if (cap_req.req && cap_req.we) begin
        $display("ERROR cycle %0d: write request", cycle);
        errors <= errors + 1;
      end
      if (worst_wait > BACKGROUND_WAIT_LIMIT) begin
        $display("ERROR cycle %0d: background wait %0d", cycle, worst_wait);
        errors <= errors + 1;
      end
    end
    last_req <= rst_n ? cap_req : '0;
    last_gnt <= cap_rsp.gnt;
  end

  always_comb begin
    cap_rsp.gnt = rst_n && cap_req.req && slot == 2'(CAP_BACKGROUND_SLOT)
        && !(competitor_r && denied < 2);
    cap_rsp.rvalid = read_valid[CAP_RD_LATENCY-1];
    // data outside rvalid is noise, so a client that samples it early fails
    cap_rsp.rdata = read_valid[CAP_RD_LATENCY-1] ? read_pipe[CAP_RD_LATENCY-1] : noise_r;
  end

  // actuator LUT read port with random grants
  lut_entry_t live_lut[2][LUT_NODES];
  int live_reads;
  logic expected_live_bank;
  logic lut_gnt_random_r;

  always @(posedge clk) lut_gnt_random_r <= $urandom % 2 == 0;

  assign lut_rd_gnt = lut_rd_req && lut_gnt_random_r;

  always @(posedge clk) begin
    if (lut_rd_gnt) begin
      lut_rd_data <= live_lut[lut_rd_bank][lut_rd_node];
      live_reads  <= live_reads + 1;
      if (lut_rd_bank != expected_live_bank) begin
        $display("ERROR cycle %0d: LUT read of bank %0d", cycle, lut_rd_bank);
        errors <= errors + 1;
      end
    end else begin
      lut_rd_data <= lut_entry_t'($urandom);
    end
  end

  // LUT write monitor
  lut_entry_t written[LUT_NODES];
  int first_write_cycle;
  int last_take_cycle;
  int start_cycle;

  always @(posedge clk) if (u_dut.take) last_take_cycle <= cycle;
  int   writes;
  int   order_errors;
  logic expected_bank;

  always @(posedge clk) begin
    if (rst_n && lut_wr.valid) begin
      if (lut_wr.node != NODE_W'(writes) || lut_wr.bank != expected_bank || lut_wr.branch != '0) begin
        order_errors <= order_errors + 1;
      end
      written[lut_wr.node] <= lut_wr.data;
      if (writes == 0) first_write_cycle <= cycle;
      writes <= writes + 1;
    end
  end

  // helpers
  int clocks;

  task automatic load_memories(input logic use_fit, input int play_index);
    for (int w = 0; w < CAP_WORDS; w++) begin
      ref_mem[w] = use_fit ? fit_ref[w] : track_ref[w];
      play_mem[play_index][w] = use_fit ? fit_play[w] : track_play[w];
      play_mem[1-play_index][w] = '1;
      for (int m = 0; m < 3; m++) reads[m][w] = 0;
    end
  endtask

  task automatic start_job(input solve_mode_e job_mode, input int job_chain, input cap_mem_e buffer,
                           input int job_log2_n, input logic job_bank, input logic job_live_bank);
    writes = 0;
    order_errors = 0;
    live_reads = 0;
    expected_bank = job_bank;
    expected_live_bank = job_live_bank;
    mode = job_mode;
    chain = CHAIN_W'(job_chain);
    play_buffer = buffer;
    log2_n = 4'(job_log2_n);
    bank = job_bank;
    live_bank = job_live_bank;
    amp_threshold = mag_t'(TRACK_THRESHOLD);
    mu = TRACK_MU;
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start  = 1'b0;
    mode   = solve_mode_e'($urandom % 2);
    chain  = CHAIN_W'($urandom);
    log2_n = 4'($urandom);
    clocks = 1;
  endtask

  task automatic wait_end(output logic ended_done, output logic ended_fail);
    ended_done = 1'b0;
    ended_fail = 1'b0;
    ended_done = done;
    ended_fail = fail;
    while (!ended_done && !ended_fail && clocks < JOB_LIMIT) begin
      @(negedge clk);
      clocks++;
      ended_done = done;
      ended_fail = fail;
    end
    repeat (2) @(negedge clk);
    if (busy) begin
      $display("ERROR: busy after the end of the job");
      errors++;
    end
  endtask

  task automatic check_reads(input int mem, input int words, input string name);
    int bad = 0;
    for (int w = 0; w < CAP_WORDS; w++) begin
      if (reads[mem][w] != (w < words ? 1 : 0)) bad++;
      if (mem == 0 && reads[1][w] + reads[2][w] != (w < words ? 1 : 0)) bad++;
    end
    if (bad != 0) begin
      $display("ERROR %s: %0d words read other than once", name, bad);
      errors++;
    end
  endtask

  task automatic check_lut(input logic [31:0] expected[LUT_NODES], input string name,
                           output int exact);
    exact = 0;
    for (int n = 0; n < LUT_NODES; n++) begin
      if (written[n] == expected[n]) begin
        exact++;
      end else if (errors < 20) begin
        $display("ERROR %s node %0d: %08x, expected %08x", name, n, written[n], expected[n]);
      end
    end
    if (exact != LUT_NODES || writes != LUT_NODES || order_errors != 0) begin
      $display("ERROR %s: %0d of 64 exact, %0d writes, %0d out of order", name, exact, writes,
               order_errors);
      errors++;
    end
  endtask

  task automatic check_slope_table(input int table_chain, input logic table_bank,
                                   input string name, output int exact);
    exact = 0;
    for (int n = 0; n < LUT_NODES; n++) begin
      slope_rd = 1'b1;
      slope_rd_chain = CHAIN_W'(table_chain);
      slope_rd_bank = table_bank;
      slope_rd_node = NODE_W'(n);
      @(negedge clk);
      slope_rd = 1'b0;
      if (slope_rd_data == fit_slope[n]) begin
        exact++;
      end else if (errors < 20) begin
        $display("ERROR %s slope node %0d: %04x, expected %04x", name, n, slope_rd_data,
                 fit_slope[n]);
      end
    end
  endtask

  // sequence
  logic ended_done, ended_fail;
  int fit_exact, fit_clocks, slope_exact, copy_exact, track_exact, track_clocks, rerun_exact;
  int fit_starved, track_starved;
  int abort_clocks;

  initial begin
    start = 1'b0;
    abort = 1'b0;
    slope_rd = 1'b0;
    slope_rd_chain = '0;
    slope_rd_bank = 1'b0;
    slope_rd_node = '0;
    mode = SOLVE_IDENTIFY;
    chain = '0;
    play_buffer = CAP_MEM_PLAY0;
    log2_n = 4'd10;
    bank = 1'b0;
    live_bank = 1'b0;
    amp_threshold = '0;
    mu = '0;
    grants = 0;
    worst_wait = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // fit on chain 0 into bank 1 from PLAY1
    load_memories(1'b1, 1);
    starved = 0;
    start_job(SOLVE_IDENTIFY, 0, CAP_MEM_PLAY1, FIT_LOG2_N, 1'b1, 1'b0);
    wait_end(ended_done, ended_fail);
    fit_clocks = clocks;
    $display("fit phases: sums %0d, node solver %0d, write and slope %0d clocks",
             last_take_cycle - start_cycle + 1, first_write_cycle - last_take_cycle - 1,
             start_cycle + fit_clocks - first_write_cycle);
    fit_starved = starved;
    if (!ended_done || sat_count != CORR_SAT_COUNT_W'(FIT_SAT) || live_reads != 0) begin
      $display("ERROR fit: done %0d fail %0d sat %0d (expected %0d), live reads %0d", ended_done,
               ended_fail, sat_count, FIT_SAT, live_reads);
      errors++;
    end
    check_lut(fit_lut, "fit", fit_exact);
    check_reads(0, 1 << (FIT_LOG2_N - 3), "fit REF");
    check_reads(2, 1 << (FIT_LOG2_N - 3), "fit PLAY1");

    // slope table of chain 0, bank 1
    check_slope_table(0, 1'b1, "fit", slope_exact);
    if (slope_exact != LUT_NODES || slope_valid != 4'b0010) begin
      $display("ERROR slope: %0d of 64 exact, valid %b", slope_exact, slope_valid);
      errors++;
    end

    // tracking on chain 1 has no slope table
    start_job(SOLVE_TRACK, 1, CAP_MEM_PLAY0, TRACK_LOG2_N, 1'b0, 1'b1);
    wait_end(ended_done, ended_fail);
    if (!ended_fail || err != ERR_NO_ALIGNMENT || writes != 0 || clocks > 4) begin
      $display("ERROR track without slope: fail %0d err %0d writes %0d clocks %0d", ended_fail,
               err, writes, clocks);
      errors++;
    end

    // tracking on chain 0 from the fitted set, live in bank 1
    for (int n = 0; n < LUT_NODES; n++) begin
      live_lut[1][n] = track_live[n];
      live_lut[0][n] = lut_entry_t'($urandom);
    end
    load_memories(1'b0, 0);
    contention = 80;
    starved = 0;
    start_job(SOLVE_TRACK, 0, CAP_MEM_PLAY0, TRACK_LOG2_N, 1'b0, 1'b1);
    wait_end(ended_done, ended_fail);
    track_clocks = clocks;
    $display("track phases: sums %0d, node solver %0d, write %0d clocks",
             last_take_cycle - start_cycle + 1, first_write_cycle - last_take_cycle - 1,
             start_cycle + track_clocks - first_write_cycle);
    track_starved = starved;
    contention = 45;
    if (!ended_done || sat_count != CORR_SAT_COUNT_W'(TRACK_SAT) || live_reads != LUT_NODES) begin
      $display("ERROR track: done %0d sat %0d (expected %0d), live reads %0d", ended_done,
               sat_count, TRACK_SAT, live_reads);
      errors++;
    end
    check_lut(track_lut, "track", track_exact);
    check_reads(0, 1 << (TRACK_LOG2_N - 3), "track REF");
    check_reads(1, 1 << (TRACK_LOG2_N - 3), "track PLAY0");

    // the candidate in bank 0 carries the live bank's table
    check_slope_table(0, 1'b0, "track copy", copy_exact);
    if (copy_exact != LUT_NODES || slope_valid != 4'b0011) begin
      $display("ERROR track copy: %0d of 64 exact, valid %b", copy_exact, slope_valid);
      errors++;
    end

    // abort in the middle of a fit
    load_memories(1'b1, 1);
    start_job(SOLVE_IDENTIFY, 1, CAP_MEM_PLAY1, FIT_LOG2_N, 1'b0, 1'b0);
    repeat (3000) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort  = 1'b0;
    clocks = 0;
    while (busy && clocks < 100) begin
      @(negedge clk);
      clocks++;
      if (done || fail) begin
        $display("ERROR abort: done or fail after abort");
        errors++;
      end
    end
    if (busy || cap_req.req || slope_valid != 4'b0011 || clocks > ABORT_LIMIT) begin
      $display("ERROR abort: still busy or requesting, slope valid %b", slope_valid);
      errors++;
    end

    // abort while the node solver divides, then the longest drain
    load_memories(1'b1, 1);
    start_job(SOLVE_IDENTIFY, 1, CAP_MEM_PLAY1, MIN_LOG2_N, 1'b0, 1'b0);
    while (!u_dut.solve_start) @(negedge clk);
    repeat (5) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    abort_clocks = 0;
    while (busy && abort_clocks < 100) begin
      @(negedge clk);
      abort_clocks++;
      if (done || fail || lut_wr.valid) begin
        $display("ERROR abort in solver: done, fail or write after abort");
        errors++;
      end
    end
    if (abort_clocks > ABORT_LIMIT) begin
      $display("ERROR abort in solver: busy for %0d clocks", abort_clocks);
      errors++;
    end

    // a fit without signal has no filled node
    for (int w = 0; w < CAP_WORDS; w++) ref_mem[w] = '0;
    start_job(SOLVE_IDENTIFY, 1, CAP_MEM_PLAY1, MIN_LOG2_N, 1'b0, 1'b0);
    wait_end(ended_done, ended_fail);
    if (!ended_fail || err != ERR_PIVOT || writes != 0 || slope_valid != 4'b0011) begin
      $display("ERROR empty fit: fail %0d err %0d writes %0d", ended_fail, err, writes);
      errors++;
    end

    // reset in the middle of a fit, then a start on the first clock after it
    load_memories(1'b1, 1);
    start_job(SOLVE_IDENTIFY, 0, CAP_MEM_PLAY1, FIT_LOG2_N, 1'b1, 1'b0);
    repeat (5000) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (slope_valid != '0 || busy || sat_count != '0 || err != ERR_NONE || lut_wr.valid
        || cap_req.req || lut_rd_req) begin
      $display("ERROR reset: slope valid %b busy %0d sat %0d err %0d", slope_valid, busy,
               sat_count, err);
      errors++;
    end
    load_memories(1'b1, 1);
    rst_n = 1'b1;
    start_job(SOLVE_IDENTIFY, 1, CAP_MEM_PLAY1, FIT_LOG2_N, 1'b1, 1'b0);
    wait_end(ended_done, ended_fail);
    check_lut(fit_lut, "fit after reset", rerun_exact);
    if (!ended_done || slope_valid != 4'b1000) begin
      $display("ERROR fit after reset: done %0d slope valid %b", ended_done, slope_valid);
      errors++;
    end

    // abort during the LUT write leaves the chain without a slope table
    start_job(SOLVE_IDENTIFY, 1, CAP_MEM_PLAY1, MIN_LOG2_N, 1'b1, 1'b0);
    while (!lut_wr.valid && clocks < JOB_LIMIT) begin
      @(negedge clk);
      clocks++;
    end
    repeat (20) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort  = 1'b0;
    clocks = 0;
    while (busy && clocks < 100) begin
      @(negedge clk);
      clocks++;
    end
    repeat (20) begin
      if (lut_wr.valid || done || fail) begin
        $display("ERROR abort in write: write, done or fail after busy fell");
        errors++;
      end
      @(negedge clk);
    end
    if (busy || clocks > ABORT_LIMIT || slope_valid != 4'b0000) begin
      $display("ERROR abort in write: busy %0d for %0d clocks, slope valid %b", busy, clocks,
               slope_valid);
      errors++;
    end

    // abort while a slope is divided
    start_job(SOLVE_IDENTIFY, 0, CAP_MEM_PLAY1, MIN_LOG2_N, 1'b1, 1'b0);
    while (!u_dut.invert_busy && clocks < JOB_LIMIT) begin
      @(negedge clk);
      clocks++;
    end
    repeat (5) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort  = 1'b0;
    clocks = 0;
    while (busy && clocks < 100) begin
      @(negedge clk);
      clocks++;
      if (done || fail || lut_wr.valid) begin
        $display("ERROR abort in slope: done, fail or write after abort");
        errors++;
      end
    end
    if (busy || clocks > ABORT_LIMIT || slope_valid != 4'b0000) begin
      $display("ERROR abort in slope: busy %0d for %0d clocks, slope valid %b", busy, clocks,
               slope_valid);
      errors++;
    end

    if (errors == 0) begin
      $display(
          "PASS bin_fit_unit fit %0d/64 nodes exact (%0d filled, %0d saturated), slope %0d/64, slope copy %0d/64, track %0d/64 (%0d changed, %0d saturated), rerun %0d/64, fit N=8192 %0d clocks (%0d stalled), track N=%0d %0d clocks (%0d stalled), %0d grants, worst grant wait %0d, abort drain %0d clocks",
          fit_exact, FIT_FILLED, FIT_SAT, slope_exact, copy_exact, track_exact, TRACK_CHANGED, TRACK_SAT,
          rerun_exact, fit_clocks, fit_starved, 1 << TRACK_LOG2_N, track_clocks, track_starved,
          grants, worst_wait, abort_clocks);
    end else begin
      $display("FAIL bin_fit_unit %0d errors", errors);
    end
    $finish;
  end

endmodule
