module ozk_formal_sva_tb;
  import ozk_pkg::*;

  localparam int CYCLES = 2_000_000;
  localparam int RESET_PERIOD = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  function automatic int unsigned random_below(int unsigned limit);
    return $urandom % limit;
  endfunction

  function automatic logic chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  // select controller
  logic        sel_strobe = 1'b0;
  logic        sel_arm = 1'b0;
  sel_e        sel_arm_sel = SEL_BYPASS;
  logic        sel_arm_now = 1'b0;
  logic        sel_withdraw = 1'b0;
  logic [31:0] sel_timeout = '0;

  ozk_select_ctrl_formal u_select (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_strobe        (sel_strobe),
      .i_arm           (sel_arm),
      .i_arm_sel       (sel_arm_sel),
      .i_arm_now       (sel_arm_now),
      .i_withdraw      (sel_withdraw),
      .i_strobe_timeout(sel_timeout)
  );

  // peak limiter
  logic  lim_valid = 1'b0;
  pair_t lim_pair = '0;
  mag_t  lim_limit = '0;

  ozk_peak_limiter_formal u_limiter (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(lim_valid),
      .i_pair (lim_pair),
      .i_limit(lim_limit)
  );

  // bank swap
  logic bank_tx_valid = 1'b0;
  logic bank_tx_slot = 1'b0;
  logic bank_play_valid = 1'b0;
  logic bank_play_first = 1'b0;
  logic bank_src_play = 1'b0;
  logic bank_apb_lut_req = 1'b0;
  logic [NODE_W-1:0] bank_apb_lut_node = '0;
  logic bank_enable_wr = 1'b0;
  logic bank_enable_value = 1'b0;
  logic bank_discard_req = 1'b0;
  logic bank_config_req = 1'b0;
  logic bank_job_busy = 1'b0;
  logic bank_job_bypass = 1'b0;
  bank_op_e bank_job_op = BANK_OP_NONE;
  logic bank_job_lut_req = 1'b0;
  logic [NODE_W-1:0] bank_job_lut_node = '0;

  ozk_bank_swap_formal u_bank_swap (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tx_valid      (bank_tx_valid),
      .i_tx_slot       (bank_tx_slot),
      .i_play_valid    (bank_play_valid),
      .i_play_first    (bank_play_first),
      .i_src_play      (bank_src_play),
      .i_strobe_timeout(sel_timeout),
      .i_apb_lut_req   (bank_apb_lut_req),
      .i_apb_lut_node  (bank_apb_lut_node),
      .i_enable_wr     (bank_enable_wr),
      .i_enable_value  (bank_enable_value),
      .i_discard_req   (bank_discard_req),
      .i_config_req    (bank_config_req),
      .i_job_busy      (bank_job_busy),
      .i_job_bypass    (bank_job_bypass),
      .i_job_op        (bank_job_op),
      .i_job_lut_req   (bank_job_lut_req),
      .i_job_lut_node  (bank_job_lut_node)
  );

  // capture controller
  localparam int SETTLE_W = 4;
  localparam int WATCHDOG_W = 32;

  logic [SETTLE_W-1:0] cap_settle = '0;
  logic [WATCHDOG_W-1:0] cap_watchdog = '0;
  logic [REJECT_COUNT_W-1:0] cap_reject_limit = '0;
  logic cap_start = 1'b0;
  logic cap_abort = 1'b0;
  cap_mode_e cap_mode = CAP_MODE_REFERENCE;
  logic [3:0] cap_log2_n = 4'(MIN_LOG2_N);
  logic [2:0] cap_log2_l = '0;
  logic cap_use_strobe = 1'b0;
  logic [ALIGN_DELAY_W-1:0] cap_delay = '0;
  orx_stream_t orx = '0;
  logic steer_ready = 1'b0;
  tap_stream_t tap = '0;
  logic [CAP_INDEX_W-1:0] play_index = '0;
  logic play_valid = 1'b0;
  logic play_new = 1'b0;
  logic [REJECT_REASONS-1:0] rep_reject = '0;
  cap_rsp_t rd_rsp = '0;
  logic wr_gnt = 1'b0;
  logic rd_gnt_r = 1'b0;
  logic [1:0] slot = '0;

  ozk_obs_capture_formal #(
      .SETTLE_W  (SETTLE_W),
      .WATCHDOG_W(WATCHDOG_W)
  ) u_capture (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_settle      (cap_settle),
      .i_watchdog    (cap_watchdog),
      .i_reject_limit(cap_reject_limit),
      .i_start       (cap_start),
      .i_abort       (cap_abort),
      .i_mode        (cap_mode),
      .i_log2_n      (cap_log2_n),
      .i_log2_l      (cap_log2_l),
      .i_use_strobe  (cap_use_strobe),
      .i_delay       (cap_delay),
      .i_orx         (orx),
      .i_steer_ready (steer_ready),
      .i_tap         (tap),
      .i_play_index  (play_index),
      .i_play_valid  (play_valid),
      .i_play_new    (play_new),
      .i_rep_reject  (rep_reject),
      .i_rd_rsp      (rd_rsp),
      .i_wr_gnt      (wr_gnt)
  );

  // per-segment behaviour, drawn at each reset
  int unsigned strobe_percent;
  int unsigned arm_percent;
  int unsigned limit_hold;
  int unsigned orx_mode;
  int unsigned orx_percent;

  task automatic draw_segment();
    case (random_below(
        4
    ))
      0: sel_timeout = '0;
      1: sel_timeout = 32'(1 + random_below(3));
      2: sel_timeout = 32'(random_below(40));
      default: sel_timeout = '1;
    endcase
    strobe_percent = random_below(4) == 0 ? 0 : 1 + random_below(25);
    arm_percent = 1 + random_below(10);
    limit_hold = random_below(3) == 0 ? 1 : 1 + random_below(40);
    orx_mode = random_below(3);
    orx_percent = 50 + random_below(51);
  endtask

  function automatic sample_t random_sample();
    case (random_below(
        4
    ))
      0: return sample_t'(random_below(3)) - sample_t'(1);
      1: return random_below(2) == 0 ? sample_t'(-32768) : sample_t'(32767);
      default: return sample_t'($urandom);
    endcase
  endfunction

  function automatic mag_t random_limit();
    case (random_below(
        4
    ))
      0: return mag_t'(random_below(4));
      1: return mag_t'(46341 + random_below(65536 - 46341));
      default: return mag_t'($urandom);
    endcase
  endfunction

  // watchdog values around the end of a reference capture reach the clock where both outcomes meet
  function automatic logic [WATCHDOG_W-1:0] random_watchdog();
    case (random_below(
        4
    ))
      0: return WATCHDOG_W'(random_below(64));
      1: return WATCHDOG_W'(500 + random_below(40));
      2: return WATCHDOG_W'(random_below(5000));
      default: return WATCHDOG_W'(20_000 + random_below(20_000));
    endcase
  endfunction

  // counts for the summary
  int unsigned acks = 0;
  int unsigned timeouts = 0;
  int unsigned arm_at_strobe = 0;
  int unsigned guard_hits = 0;
  int unsigned limit_changes = 0;
  int unsigned starts = 0;
  int unsigned dones = 0;
  int unsigned fails = 0;
  int unsigned orx_dropped_fails = 0;
  int unsigned bank_writes = 0;
  int unsigned bank_flips = 0;
  int unsigned bank_discards = 0;
  int unsigned withdraws = 0;
  int unsigned arms_now = 0;
  int unsigned bank_withdraws = 0;
  int unsigned bank_arms_now = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      acks <= acks + 32'(u_select.ack);
      timeouts <= timeouts + 32'(u_select.timeout_hit);
      arm_at_strobe <= arm_at_strobe + 32'(sel_arm && sel_strobe);
      guard_hits <= guard_hits + 32'(u_limiter.guard_hit);
      starts <= starts + 32'(u_capture.start_taken);
      dones <= dones + 32'(u_capture.done);
      fails <= fails + 32'(u_capture.fail);
      orx_dropped_fails <= orx_dropped_fails + 32'(u_capture.fail && orx_mode == 1);
      bank_writes <= bank_writes + 32'(u_bank_swap.lut_wr[0].valid);
      bank_flips <= bank_flips + 32'(u_bank_swap.ack && u_bank_swap.live_sel != SEL_BYPASS);
      bank_discards <= bank_discards + 32'(u_bank_swap.discard);
      withdraws <= withdraws + 32'(u_select.expect_withdraw);
      arms_now <= arms_now + 32'(sel_arm && sel_arm_now);
      bank_withdraws <= bank_withdraws + 32'(u_bank_swap.u_act.u_select_ctrl.withdraw);
      bank_arms_now <= bank_arms_now + 32'(u_bank_swap.arm && u_bank_swap.arm_now);
    end
  end

  // stimulus, applied away from the active edge
  int unsigned hold_count = 0;

  always @(negedge clk) begin
    cycle <= cycle + 1;

    if (cycle % RESET_PERIOD < 3) begin
      rst_n <= 1'b0;
      if (cycle % RESET_PERIOD == 0) draw_segment();
    end else begin
      rst_n <= 1'b1;
    end

    sel_strobe   <= chance(strobe_percent);
    sel_arm      <= chance(arm_percent);
    sel_arm_sel  <= sel_e'(random_below(3));
    sel_arm_now  <= chance(20);
    sel_withdraw <= chance(arm_percent);
    if (chance(arm_percent) && chance(30)) begin
      sel_arm    <= 1'b1;
      sel_strobe <= 1'b1;
    end

    lim_valid <= chance(90);
    lim_pair  <= {random_sample(), random_sample(), random_sample(), random_sample()};
    if (hold_count == 0) begin
      lim_limit <= random_limit();
      hold_count <= random_below(limit_hold);
      limit_changes <= limit_changes + 1;
    end else begin
      hold_count <= hold_count - 1;
    end

    bank_tx_valid <= chance(90);
    bank_tx_slot <= chance(strobe_percent);
    bank_play_valid <= chance(90);
    bank_play_first <= chance(strobe_percent);
    if (chance(1)) bank_src_play <= !bank_src_play;
    bank_apb_lut_req <= chance(5);
    bank_apb_lut_node <= NODE_W'($urandom);
    bank_enable_wr <= chance(1);
    bank_enable_value <= chance(70);
    bank_discard_req <= chance(10);
    bank_config_req <= chance(1) && chance(5);
    if (chance(2)) bank_job_busy <= !bank_job_busy;
    if (chance(2)) bank_job_bypass <= chance(30);
    bank_job_op <= chance(4) ? bank_op_e'(1 + random_below(9)) : BANK_OP_NONE;
    bank_job_lut_req <= chance(30);
    bank_job_lut_node <= NODE_W'($urandom);

    cap_start <= !u_capture.busy && chance(2);
    cap_abort <= chance(1) && chance(5);
    cap_mode <= cap_mode_e'(random_below(3));
    cap_log2_n <= 4'(MIN_LOG2_N);
    cap_log2_l <= 3'(random_below(2));
    cap_use_strobe <= chance(20);
    cap_delay <= ALIGN_DELAY_W'(random_below(8));
    cap_settle <= SETTLE_W'(random_below(8));
    cap_watchdog <= random_watchdog();
    cap_reject_limit <= REJECT_COUNT_W'(random_below(4));

    // orx valid steady, dropped for the segment, or with random gaps
    orx.valid <= orx_mode == 0 || orx_mode == 2 && chance(orx_percent);
    orx.over <= chance(2) ? 2'(random_below(4)) : '0;
    orx.pair <= orx_pair_t'({$urandom, $urandom});
    steer_ready <= !chance(1);
    tap.valid <= chance(95);
    tap.slot <= chance(5);
    tap.pair <= {$urandom, $urandom};
    play_valid <= !chance(1);
    play_new <= chance(1) && chance(10);
    play_index <= play_new ? '0 : play_index + CAP_INDEX_W'(2);
    rep_reject <= chance(1) ? REJECT_REASONS'(1 << random_below(REJECT_REASONS)) : '0;

    // capture memory slots, read port in slot 0 and write port in slot 1
    slot <= slot + 2'd1;
    rd_rsp.gnt <= u_capture.rd_req.req && slot == 2'd3;
    wr_gnt <= u_capture.wr_req.req && slot == 2'd0;
    rd_gnt_r <= rd_rsp.gnt;
    rd_rsp.rvalid <= rd_gnt_r;
    rd_rsp.rdata <= {10{$urandom}};

    if (cycle == CYCLES) begin
      if (acks == 0 || timeouts == 0 || arm_at_strobe == 0 || guard_hits == 0 || starts == 0
          || dones == 0 || orx_dropped_fails == 0 || bank_writes == 0 || bank_flips == 0 || bank_discards == 0
          || withdraws == 0 || arms_now == 0 || bank_withdraws == 0 || bank_arms_now == 0) begin
        $display(
            "FAIL formal_sva: a property was never exercised (acks %0d, timeouts %0d, arm at strobe %0d, guard hits %0d, captures %0d, done %0d, fail with ORx dropped %0d, LUT writes %0d, flips to a bank %0d, discards %0d, withdraws %0d, immediate arms %0d, bank withdraws %0d, bank immediate arms %0d)",
            acks, timeouts, arm_at_strobe, guard_hits, starts, dones, orx_dropped_fails,
            bank_writes, bank_flips, bank_discards, withdraws, arms_now, bank_withdraws,
            bank_arms_now);
        $fatal(1);
      end
      $display(
          "formal_sva run: %0d clocks, acks %0d, timeouts %0d, arm at strobe %0d, guard hits %0d, limit changes %0d, captures %0d, done %0d, fail %0d, fail with ORx dropped %0d, LUT writes %0d, flips to a bank %0d, discards %0d, withdraws %0d, immediate arms %0d, bank withdraws %0d, bank immediate arms %0d",
          CYCLES, acks, timeouts, arm_at_strobe, guard_hits, limit_changes, starts, dones, fails,
          orx_dropped_fails, bank_writes, bank_flips, bank_discards, withdraws, arms_now,
          bank_withdraws, bank_arms_now);
      $finish;
    end
  end

endmodule
