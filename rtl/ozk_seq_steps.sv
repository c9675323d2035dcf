module ozk_seq_steps
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // orders and parameters of the job
    /* verilator lint_off UNUSEDSIGNAL */
    // the trial orders go to the trial leaf directly
    input seq_order_t i_order,
    /* verilator lint_on UNUSEDSIGNAL */
    input job_e i_job,
    input logic i_starting,
    input logic i_slot_start,
    input logic [3:0] i_iterations,
    input logic [2:0] i_log2_l,
    input logic i_estimate,
    input logic [15:0] i_margin,
    input logic [15:0] i_peak_tolerance,
    input fp32_t i_alarm,
    input logic i_take_live,
    input fp32_t i_err_norm,
    input fp32_t i_ref_norm,
    output fp32_t o_live_err,
    output fp32_t o_live_ref,
    output logic [15:0] o_peak_floor,
    input logic i_bypass_reached,
    input logic i_live_restored,

    // answers of the ILC and score leaves
    output seq_leaf_t o_ilc,
    output logic o_ilc_play_start,
    output logic [ILC_ITER_W-1:0] o_iteration,
    output seq_leaf_t o_score,
    output logic o_score_play_start,
    output logic o_score_take,
    output logic o_score_alarm,
    output logic o_score_ref_done,

    // requests of the main sequence and of the trial leaf
    input bank_op_e i_main_op,
    input bank_op_e i_trial_op,
    input logic i_trial_cap_start,
    input logic i_trial_pass_start,
    input logic i_trial_single,
    input logic i_trial_decide_start,
    input fp32_t i_trial_a,
    input fp32_t i_trial_b,
    input fp32_t i_trial_c,
    input fp32_t i_trial_d,
    output logic o_decide_busy,
    output logic o_decide_done,
    output logic o_decide_pass,

    // merged requests to the bank manager, observation unit, ILC engine and fit
    output bank_op_e o_bank_op,
    input logic i_steer_ready,
    output logic o_cap_start,
    output cap_mode_e o_cap_mode,
    output logic o_cap_use_strobe,
    output logic [2:0] o_cap_log2_l,
    input logic i_cap_busy,
    input logic i_cap_done,
    input logic i_cap_fail,
    input err_e i_cap_err,
    output logic o_align_start,
    input logic i_align_done,
    input logic i_align_fail,
    input err_e i_align_err,
    input logic i_play_new,
    input cap_mem_e i_play_buffer,
    output logic o_pass_start,
    output ilc_pass_e o_pass_kind,
    output cap_mem_e o_pass_src,
    output cap_mem_e o_pass_dst,
    output cap_mode_e o_pass_mode,
    output logic [2:0] o_pass_log2_l,
    input logic i_pass_busy,
    input logic i_pass_done,
    input logic i_pass_fail,
    input err_e i_pass_err,
    output logic o_gram_start,
    output solve_mode_e o_fit_mode,
    output cap_mem_e o_fit_rhs_mem
);

  job_e job_r;
  logic live_job;
  logic slot_start_r;
  logic [3:0] job_iterations;
  logic [2:0] job_log2_l;
  logic estimate_r;
  fp32_t alarm_r;
  fp32_t live_err_r, live_ref_r;
  fp32_t margin_fp_r;
  logic [15:0] peak_floor_r;
  logic bypass_reached;
  logic live_restored;

  assign job_r = i_job;
  assign live_job = job_r == JOB_TRACK || job_r == JOB_MONITOR;
  assign slot_start_r = i_slot_start;
  assign job_iterations = i_iterations;
  assign job_log2_l = i_log2_l;
  assign estimate_r = i_estimate;
  assign alarm_r = i_alarm;
  assign bypass_reached = i_bypass_reached;
  assign live_restored = i_live_restored;

  // decision, a * b * m <= c * d
  logic decide_start;
  logic decide_busy;
  logic decide_done;
  logic decide_pass;
  logic monitor_decide;

  assign monitor_decide = job_r == JOB_MONITOR;

  fp32_t trial_a;
  fp32_t trial_b;
  fp32_t trial_c;
  fp32_t trial_d;

  assign trial_a = i_trial_a;
  assign trial_b = i_trial_b;
  assign trial_c = i_trial_c;
  assign trial_d = i_trial_d;

  ozk_seq_decide u_decide (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(decide_start),
      .i_a    (monitor_decide ? live_err_r : trial_a),
      .i_b    (monitor_decide ? FP_ONE : trial_b),
      .i_m    (monitor_decide ? FP_ONE : margin_fp_r),
      .i_c    (monitor_decide ? live_ref_r : trial_c),
      .i_d    (monitor_decide ? alarm_r : trial_d),
      .o_busy (decide_busy),
      .o_done (decide_done),
      .o_pass (decide_pass)
  );

  // margin, Q4.12 to FP32
  localparam int MARGIN_W = 17;
  localparam int MARGIN_FRAC = 12;
  logic  margin_valid;
  fp32_t margin_fp;

  ozk_fp_from_fixed #(
      .WIDTH(MARGIN_W),
      .FRAC (MARGIN_FRAC)
  ) u_margin (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_starting),
      .i_data ({1'b0, i_margin}),
      .i_scale('0),
      .o_valid(margin_valid),
      .o_data (margin_fp)
  );

  // init pass and K iterations
  logic ilc_start;
  logic ilc_stop;
  logic ilc_busy;
  logic ilc_done;
  logic ilc_fail;
  err_e ilc_err;
  phase_e ilc_phase;
  logic [ILC_ITER_W-1:0] iteration;
  cap_mem_e last_buffer;
  logic ilc_cap_start;
  logic ilc_play_start;
  logic ilc_pass_start;
  ilc_pass_e ilc_pass_kind;
  cap_mem_e ilc_pass_src;
  cap_mem_e ilc_pass_dst;

  assign ilc_start = i_order.ilc_start;
  assign ilc_stop  = i_order.ilc_stop;

  ozk_seq_ilc u_ilc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (ilc_start),
      .i_stop          (ilc_stop),
      .i_iterations    (job_iterations),
      .i_estimate      (estimate_r),
      .o_busy          (ilc_busy),
      .o_done          (ilc_done),
      .o_fail          (ilc_fail),
      .o_err           (ilc_err),
      .o_phase         (ilc_phase),
      .o_iteration     (iteration),
      .o_last_buffer   (last_buffer),
      .i_bypass_reached(bypass_reached),
      .i_steer_ready   (i_steer_ready),
      .o_cap_start     (ilc_cap_start),
      .i_cap_busy      (i_cap_busy),
      .i_cap_done      (i_cap_done),
      .i_cap_fail      (i_cap_fail),
      .i_cap_err       (i_cap_err),
      .o_play_start    (ilc_play_start),
      .i_play_new      (i_play_new),
      .i_play_buffer   (i_play_buffer),
      .o_pass_start    (ilc_pass_start),
      .o_pass_kind     (ilc_pass_kind),
      .o_pass_src      (ilc_pass_src),
      .o_pass_dst      (ilc_pass_dst),
      .i_pass_busy     (i_pass_busy),
      .i_pass_done     (i_pass_done),
      .i_pass_fail     (i_pass_fail),
      .i_pass_err      (i_pass_err),
      .o_gram_start    (o_gram_start),
      .o_align_start   (o_align_start),
      .i_align_done    (i_align_done),
      .i_align_fail    (i_align_fail),
      .i_align_err     (i_align_err)
  );

  // capture-and-score steps
  logic score_start;
  seq_step_e score_step;
  logic score_stop;
  logic score_busy;
  logic score_done;
  logic score_fail;
  err_e score_err;
  phase_e score_phase;
  logic score_ref_done;
  logic score_play_start;
  logic score_cap_start;
  cap_mode_e score_cap_mode;
  logic score_pass_start;
  ilc_pass_e score_pass_kind;
  logic score_take;
  logic score_decide_start;
  logic score_alarm;
  seq_answer_t cap_answer;
  seq_answer_t pass_answer;

  assign score_start = i_order.score_start;
  assign score_step  = i_order.score_step;
  assign score_stop  = i_order.score_stop;
  assign cap_answer  = '{busy: i_cap_busy, done: i_cap_done, fail: i_cap_fail, err: i_cap_err};
  assign pass_answer = '{busy: i_pass_busy, done: i_pass_done, fail: i_pass_fail, err: i_pass_err};

  ozk_seq_score u_score (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (score_start),
      .i_step         (score_step),
      .i_stop         (score_stop),
      .i_job          (job_r),
      .o_busy         (score_busy),
      .o_done         (score_done),
      .o_fail         (score_fail),
      .o_err          (score_err),
      .o_phase        (score_phase),
      .o_ref_done     (score_ref_done),
      .i_live_restored(live_restored),
      .i_steer_ready  (i_steer_ready),
      .o_play_start   (score_play_start),
      .i_play_new     (i_play_new),
      .o_cap_start    (score_cap_start),
      .o_cap_mode     (score_cap_mode),
      .i_cap          (cap_answer),
      .o_pass_start   (score_pass_start),
      .o_pass_kind    (score_pass_kind),
      .i_pass         (pass_answer),
      .o_take_norms   (score_take),
      .o_decide_start (score_decide_start),
      .i_decide_done  (decide_done),
      .i_decide_pass  (decide_pass),
      .o_alarm        (score_alarm)
  );

  // requests of the main sequence and of the three leaves, never at once
  bank_op_e main_op;
  bank_op_e trial_op;
  logic trial_cap_start;
  logic trial_pass_start;
  logic trial_single;
  logic trial_decide_start;

  assign main_op = i_main_op;
  assign trial_op = i_trial_op;
  assign trial_cap_start = i_trial_cap_start;
  assign trial_pass_start = i_trial_pass_start;
  assign trial_single = i_trial_single;
  assign trial_decide_start = i_trial_decide_start;

  always_comb begin
    o_bank_op = main_op == BANK_OP_NONE ? trial_op : main_op;
    o_cap_start = score_cap_start || ilc_cap_start || trial_cap_start;
    o_cap_mode = score_cap_start ? score_cap_mode : (live_job ? CAP_MODE_LIVE : CAP_MODE_AVERAGED);
    o_cap_use_strobe = slot_start_r && o_cap_mode == CAP_MODE_REFERENCE;
    o_cap_log2_l = o_cap_mode == CAP_MODE_AVERAGED && !trial_single ? job_log2_l : '0;
    o_pass_start = score_pass_start || ilc_pass_start || trial_pass_start;
    o_pass_kind = ilc_pass_start ? ilc_pass_kind : (score_pass_start ? score_pass_kind : PASS_NMSE);
    o_pass_src = ilc_pass_start ? ilc_pass_src : CAP_MEM_PLAY0;
    o_pass_dst = ilc_pass_start ? ilc_pass_dst : CAP_MEM_PLAY0;
    o_pass_mode = live_job ? CAP_MODE_LIVE : CAP_MODE_AVERAGED;
    o_pass_log2_l = live_job || trial_single ? '0 : job_log2_l;
    o_fit_mode = job_r == JOB_TRACK ? SOLVE_TRACK : SOLVE_IDENTIFY;
    o_fit_rhs_mem = job_r == JOB_TRACK ? CAP_MEM_PLAY0 : last_buffer;
    decide_start = score_decide_start || trial_decide_start;
  end

  // decision operands
  always_ff @(posedge i_clk) begin
    if (margin_valid) margin_fp_r <= margin_fp;
    if (i_starting) peak_floor_r <= i_peak_tolerance;
    if (i_take_live) begin
      live_err_r <= i_err_norm;
      live_ref_r <= i_ref_norm;
    end
  end

  assign o_live_err = live_err_r;
  assign o_live_ref = live_ref_r;
  assign o_peak_floor = peak_floor_r;
  assign o_ilc = '{
          busy: ilc_busy,
          done: ilc_done,
          fail: ilc_fail,
          err: ilc_err,
          phase: ilc_phase
      };
  assign o_ilc_play_start = ilc_play_start;
  assign o_iteration = iteration;
  assign o_score = '{
          busy: score_busy,
          done: score_done,
          fail: score_fail,
          err: score_err,
          phase: score_phase
      };
  assign o_score_play_start = score_play_start;
  assign o_score_take = score_take;
  assign o_score_alarm = score_alarm;
  assign o_score_ref_done = score_ref_done;
  assign o_decide_busy = decide_busy;
  assign o_decide_done = decide_done;
  assign o_decide_pass = decide_pass;

`ifndef SYNTHESIS
  a_one_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {main_op != BANK_OP_NONE, trial_op != BANK_OP_NONE}
  ) && $onehot0(
      {score_cap_start, ilc_cap_start, trial_cap_start}
  ) && $onehot0(
      {score_pass_start, ilc_pass_start, trial_pass_start}
  ));

  a_one_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_start |-> !decide_busy && !(score_decide_start && trial_decide_start));
`endif

endmodule
