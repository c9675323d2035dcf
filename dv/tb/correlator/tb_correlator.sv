module tb_correlator;
  import ozk_pkg::*;

  `include "cases.svh"

  localparam int CONFIG_WORDS = 7 + MAX_BRANCHES + COEFFS;
  localparam int WATCHDOG = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic start;
  logic abort;
  logic gram;
  logic rhs;
  cap_mem_e rhs_mem;
  logic [3:0] log2_n;
  branch_cfg_t [MAX_BRANCHES-1:0] branch_cfg;
  coeff_map_t [COEFFS-1:0] coeff_map;
  col_shift_t [COEFFS-1:0] col_shift;
  logic busy;
  logic done;
  logic [CORR_PASS_W-1:0] pass_index;
  logic [CORR_SAT_COUNT_W-1:0] sat_count;
  cap_req_t cap_req;
  cap_rsp_t cap_rsp;
  logic gram_we;
  logic [GRAM_ADDR_W-1:0] gram_addr;
  cfp32_t gram_wdata;

  ozk_correlator u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_abort     (abort),
      .i_gram      (gram),
      .i_rhs       (rhs),
      .i_rhs_mem   (rhs_mem),
      .i_log2_n    (log2_n),
      .i_branch_cfg(branch_cfg),
      .i_coeff_map (coeff_map),
      .o_busy      (busy),
      .o_done      (done),
      .o_pass_index(pass_index),
      .o_sat_count (sat_count),
      .o_col_shift (col_shift),
      .o_cap_req   (cap_req),
      .i_cap_rsp   (cap_rsp),
      .o_gram_we   (gram_we),
      .o_gram_addr (gram_addr),
      .o_gram_wdata(gram_wdata)
  );

  // capture memory model, the correlator sees slot 3 only, taken by other
  // background clients at random
  logic [REF_WORD_W-1:0] ref_mem[CAP_WORDS];
  logic [PLAY_WORD_W-1:0] play0_mem[CAP_WORDS];
  logic [PLAY_WORD_W-1:0] play1_mem[CAP_WORDS];
  logic [1:0] slot_r;
  logic slot_free_r;
  int grant_percent;
  logic [CAP_RD_LATENCY-1:0] read_pipe_r;
  logic [OBS_WORD_W-1:0] read_data_r[CAP_RD_LATENCY];
  int protocol_errors;
  int grants;
  int waits;
  int worst_wait;
  cap_req_t held_r;
  logic holding_r;

  assign cap_rsp.gnt = cap_req.req && slot_r == 2'(CAP_BACKGROUND_SLOT) && slot_free_r;
  assign cap_rsp.rvalid = read_pipe_r[CAP_RD_LATENCY-1];
  assign cap_rsp.rdata = read_data_r[CAP_RD_LATENCY-1];

  logic clear;

  always_ff @(posedge clk) begin
    if (clear) begin
      protocol_errors <= 0;
      grants <= 0;
      waits <= 0;
      worst_wait <= 0;
    end
    if (!rst_n) begin
      slot_r <= '0;
      read_pipe_r <= '0;
      holding_r <= 1'b0;
    end else begin
      slot_r <= slot_r + 2'd1;
      read_pipe_r <= {read_pipe_r[CAP_RD_LATENCY-2:0], cap_rsp.gnt};
      holding_r <= cap_req.req && !cap_rsp.gnt;
      if (cap_req.req && !cap_rsp.gnt) waits <= waits + 1;
      if (cap_rsp.gnt) begin
        grants <= grants + 1;
        if (waits > worst_wait) worst_wait <= waits;
        waits <= 0;
      end
      if (holding_r && (!cap_req.req || cap_req.mem != held_r.mem || cap_req.addr != held_r.addr)) begin
        protocol_errors <= protocol_errors + 1;
        $display("ERROR request changed before its grant");
      end
      if (cap_req.req && (cap_req.we || !(cap_req.mem inside {CAP_MEM_REF, CAP_MEM_PLAY0, CAP_MEM_PLAY1}))) begin
        protocol_errors <= protocol_errors + 1;
        $display("ERROR request for mem %0d we %0d", cap_req.mem, cap_req.we);
      end
    end
    slot_free_r <= $urandom_range(99) < grant_percent;
    held_r <= cap_req;
    read_data_r[0] <= '0;
    if (cap_rsp.gnt) begin
      case (cap_req.mem)
        CAP_MEM_REF: read_data_r[0] <= OBS_WORD_W'(ref_mem[cap_req.addr]);
        CAP_MEM_PLAY0: read_data_r[0] <= OBS_WORD_W'(play0_mem[cap_req.addr]);
        default: read_data_r[0] <= OBS_WORD_W'(play1_mem[cap_req.addr]);
      endcase
    end
    for (int stage = 1; stage < CAP_RD_LATENCY; stage++) begin
      read_data_r[stage] <= read_data_r[stage-1];
    end
  end

  // Gram store sink
  int write_count[GRAM_DEPTH];
  cfp32_t write_data[GRAM_DEPTH];
  int stray_writes;
  int done_count;
  int clock_count;
  int last_write_clock;
  int done_gap;

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int address = 0; address < GRAM_DEPTH; address++) begin
        write_count[address] <= 0;
      end
      stray_writes <= 0;
      done_count   <= 0;
    end else if (rst_n && gram_we) begin
      if (32'(gram_addr) < GRAM_DEPTH) begin
        write_count[gram_addr] <= write_count[gram_addr] + 1;
        write_data[gram_addr]  <= gram_wdata;
      end else begin
        stray_writes <= stray_writes + 1;
      end
    end
    clock_count <= clock_count + 1;
    if (rst_n && gram_we) last_write_clock <= clock_count;
    if (!clear && rst_n && done) begin
      done_count <= done_count + 1;
      done_gap   <= clock_count - last_write_clock;
    end
  end

  task automatic clear_record();
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
  endtask

  task automatic wait_clocks(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // run one case
  logic [15:0] config_words[CONFIG_WORDS];
  int result_file;

  task automatic pulse_start();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic run_case(int number);
    int event_kind;
    int event_clock;
    int clocks;
    int start_clock;
    int timer;
    int event_pass;
    bit event_done;
    col_shift_t shift_value;

    $readmemh($sformatf("case%0d_cfg.hex", number), config_words);
    $readmemh($sformatf("case%0d_ref.hex", number), ref_mem);
    $readmemh($sformatf("case%0d_play0.hex", number), play0_mem);
    $readmemh($sformatf("case%0d_play1.hex", number), play1_mem);

    log2_n = config_words[0][3:0];
    gram = config_words[1][0];
    rhs = config_words[2][0];
    rhs_mem = cap_mem_e'(config_words[3][2:0]);
    grant_percent = int'(config_words[4]);
    event_kind = int'(config_words[5]);
    event_clock = int'(config_words[6]);
    for (int branch = 0; branch < MAX_BRANCHES; branch++) begin
      branch_cfg[branch] = branch_cfg_t'(config_words[7+branch][7:0]);
    end
    for (int coeff = 0; coeff < COEFFS; coeff++) begin
      coeff_map[coeff] = coeff_map_t'(config_words[7+MAX_BRANCHES+coeff][7:0]);
    end

    // reset, then start on the first clock after it
    rst_n <= 1'b0;
    clear_record();
    wait_clocks(3);
    rst_n <= 1'b1;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    start_clock = 0;
    timer = 0;
    event_done = 0;
    event_pass = -1;
    clocks = -1;
    while (clocks < 0) begin
      @(posedge clk);
      timer++;
      if (timer - start_clock > WATCHDOG) begin
        $display("ERROR case %0d watchdog, pass %0d", number, pass_index);
        $fatal(1, "watchdog");
      end
      if (!event_done && event_kind != 0 && timer == event_clock) begin
        event_done = 1;
        event_pass = int'(pass_index);
        case (event_kind)
          1: begin
            // a start while busy is ignored
            gram   <= 1'b0;
            log2_n <= 4'd13;
            start  <= 1'b1;
            @(posedge clk);
            start  <= 1'b0;
            gram   <= config_words[1][0];
            log2_n <= config_words[0][3:0];
            timer++;
          end
          2: begin
            abort <= 1'b1;
            @(posedge clk);
            abort <= 1'b0;
            timer++;
            while (busy) begin
              @(posedge clk);
              timer++;
            end
            if (done_count != 0) $display("ERROR done after abort");
            wait_clocks(3);
            clear_record();
            pulse_start();
            timer += 5;
            start_clock = timer;
          end
          default: begin
            rst_n <= 1'b0;
            clear_record();
            wait_clocks(2);
            rst_n <= 1'b1;
            pulse_start();
            timer += 4;
            start_clock = timer;
          end
        endcase
      end
      if (done && event_kind == 4 && !event_done) begin
        // the b pass alone, with the exponents held from the Gram run
        event_done = 1;
        gram <= 1'b0;
        rhs <= 1'b1;
        @(posedge clk);
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
        gram <= config_words[1][0];
        rhs <= config_words[2][0];
        timer += 2;
        start_clock = timer;
      end else if (done) begin
        clocks = timer - start_clock;
      end
    end
    wait_clocks(20);

    $fdisplay(result_file, "CASE %0d clocks %0d sat %0d busy %0d dones %0d", number, clocks,
              sat_count, busy, done_count);
    $fdisplay(result_file, "STATS stray %0d protocol %0d grants %0d worst_wait %0d", stray_writes,
              protocol_errors, grants, worst_wait);
    $fdisplay(result_file, "STATS event_pass %0d done_gap %0d", event_pass, done_gap);
    // Each exponent goes through a variable of its own type, because printing
    // a positive element of the signed packed array straight away shows the
    // neighbouring elements as well.
    for (int coeff = 0; coeff < COEFFS; coeff++) begin
      shift_value = col_shift[coeff];
      $fdisplay(result_file, "S %0d %0d", coeff, shift_value);
    end
    for (int address = 0; address < GRAM_DEPTH; address++) begin
      if (write_count[address] != 0) begin
        $fdisplay(result_file, "W %0d %0d %08x %08x", address, write_count[address],
                  write_data[address].re, write_data[address].im);
      end
    end
    $fdisplay(result_file, "END %0d", number);
  endtask

  initial begin
    start = 1'b0;
    abort = 1'b0;
    gram = 1'b0;
    rhs = 1'b0;
    rhs_mem = CAP_MEM_PLAY0;
    log2_n = 4'd10;
    branch_cfg = '0;
    coeff_map = '0;
    grant_percent = 100;
    clear = 1'b0;
    clock_count = 0;
    last_write_clock = 0;
    done_gap = 0;
    result_file = $fopen("results.txt", "w");

    // a start with no pass set is done on the next clock and writes nothing
    rst_n <= 1'b0;
    clear_record();
    wait_clocks(3);
    rst_n <= 1'b1;
    pulse_start();
    @(posedge clk);
    if (!done || busy) $display("ERROR empty start: done %0d busy %0d", done, busy);
    wait_clocks(30);
    if (done_count != 1 || write_count.sum() != 0)
      $display("ERROR empty start wrote or repeated done");
    for (int number = 0; number < CASES; number++) begin
      run_case(number);
      $display("case %0d finished", number);
    end
    $fdisplay(result_file, "FINISHED");
    $fclose(result_file);
    $finish;
  end

endmodule
