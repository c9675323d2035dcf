module ozk_seq
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,

    // commands and job parameters
    input job_cmd_t i_job_cmd,
    input ilc_cfg_t i_ilc_cfg,
    input cap_cfg_t i_cap_cfg,
    input solver_cfg_t i_solver_cfg,
    input align_t [CHAINS-1:0] i_align,
    input logic [15:0] i_margin,
    input fp32_t i_nmse_alarm,
    input logic [15:0] i_peak_tolerance,
    input logic [31:0] i_timer_interval,
    input logic i_auto_track,
    input logic i_auto_monitor,
    input logic [CHAINS-1:0] i_auto_chains,
    input logic [31:0] i_strobe_timeout,
    input logic i_align_fixed,

    // parameters latched at job start
    output ilc_cfg_t o_ilc_cfg,
    output cap_cfg_t o_cap_cfg,
    output solver_cfg_t o_solver_cfg,
    output align_t o_align,

    // register block
    output job_status_t o_job_status,
    output log_entry_t o_log,
    output logic o_job_done,
    output logic o_job_error,
    output logic o_nmse_alarm,
    output nmse_update_t o_nmse,
    output fp32_t [CHAINS-1:0] o_noise_energy,
    output peak_power_t [CHAINS-1:0][1:0] o_bank_peak,
    output orx_steer_t o_orx_steer,
    output logic o_ref_locked,
    input logic i_ref_written,

    // bank manager and actuators
    input bank_status_t [CHAINS-1:0] i_bank_status,
    input sel_e [CHAINS-1:0] i_act_sel,
    input logic [CHAINS-1:0] i_act_drain,
    input tap_stream_t [CHAINS-1:0] i_tap,
    output logic o_job_busy,
    output logic [CHAIN_W-1:0] o_job_chain,
    output logic o_job_bypass,
    output bank_op_e o_bank_op,
    input logic i_bank_op_done,
    input logic i_bank_op_ok,
    output logic [CHAINS-1:0] o_src_play,

    // observation unit
    output logic o_steer_req,
    input logic i_steer_ready,
    output logic o_cap_start,
    output logic o_cap_abort,
    output cap_mode_e o_cap_mode,
    output logic o_cap_use_strobe,
    output logic [3:0] o_cap_log2_n,
    output logic [2:0] o_cap_log2_l,
    input logic i_cap_busy,
    input logic i_cap_done,
    input logic i_cap_fail,
    input err_e i_cap_err,
    output logic o_align_start,
    input logic i_align_busy,
    input logic i_align_done,
    input logic i_align_fail,
    input err_e i_align_err,
    input align_update_t i_align_update,

    // measured alignment and step to the chain registers
    output align_update_t o_align_update,

    // ILC engine
    output logic o_play_start,
    output cap_mem_e o_play_source,
    output logic o_play_stop,
    input logic i_play_new,
    input logic i_play_active,
    input cap_mem_e i_play_buffer,
    output logic o_pass_start,
    output ilc_pass_e o_pass_kind,
    output logic [ILC_ITER_W-1:0] o_pass_iteration,
    output cap_mem_e o_pass_src,
    output cap_mem_e o_pass_dst,
    output cap_mode_e o_pass_mode,
    output logic [2:0] o_pass_log2_l,
    output logic o_pass_abort,
    input logic i_pass_busy,
    input logic i_pass_done,
    input logic i_pass_fail,
    input err_e i_pass_err,
    input logic i_cond_busy,
    input fp32_t i_err_norm,
    input fp32_t i_ref_norm,
    input logic [STEP_W-1:0] i_auto_step,
    input logic i_auto_step_valid,

    // correlator, solver and LUT generator
    output logic o_gram_start,
    output logic o_fit_start,
    output solve_mode_e o_fit_mode,
    output cap_mem_e o_fit_rhs_mem,
    output logic o_fit_abort,
    input logic i_fit_busy,
    input logic i_fit_writing,
    input logic i_fit_done,
    input logic i_fit_fail,
    input err_e i_fit_err,
    input phase_e i_fit_phase
);

  // job state
  logic job_busy;
  logic job_starting;
  logic job_ending;
  logic job_begin;
  logic job_latch;
  logic job_in_ilc;
  logic job_end_use_ref;
  job_e job_nxt;
  logic [CHAIN_W-1:0] chain_nxt;
  job_e job_r;
  logic [CHAIN_W-1:0] chain_r;
  logic slot_start_r;
  logic bypass_r;
  logic playing_r;
  err_e result_r;
  phase_e phase;
  log_entry_t log_nxt;
  logic done_nxt;
  logic error_nxt;
  logic alarm_nxt;
  logic take_live;
  bank_op_e main_op;
  seq_order_t order;

  // parameters latched at the job start
  logic [3:0] job_iterations;
  logic [2:0] job_log2_l;
  logic [3:0] job_log2_n;
  logic [31:0] job_watchdog;
  logic job_known;
  logic estimate_r;
  fp32_t alarm_r;
  fp32_t live_err;
  fp32_t live_ref;
  logic [15:0] peak_floor;

  // selected chain views
  /* verilator lint_off UNUSEDSIGNAL */
  // the sequencer looks at a few fields of the bank status only
  bank_status_t status;
  /* verilator lint_on UNUSEDSIGNAL */
  sel_e act_sel;
  logic act_drain;
  /* verilator lint_off UNUSEDSIGNAL */
  // the verified peak needs no slot strobe
  tap_stream_t tap;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    status = i_bank_status[0];
    act_sel = i_act_sel[0];
    act_drain = i_act_drain[0];
    tap = i_tap[0];
    for (int c = 0; c < CHAINS; c++) begin
      if (chain_r == CHAIN_W'(c)) begin
        status = i_bank_status[c];
        act_sel = i_act_sel[c];
        act_drain = i_act_drain[c];
        tap = i_tap[c];
      end
    end
  end

  logic live_theta_valid;
  logic live_restored;
  logic bypass_reached;

  assign live_theta_valid = status.live != SEL_BYPASS && status.theta_valid[status.live==SEL_BANK1];
  assign live_restored = status.trial == TRIAL_IDLE && !status.change_armed &&
      act_sel == status.live;
  assign bypass_reached = act_sel == SEL_BYPASS && !status.change_armed;

  // REF owner tag and parameters of the job
  logic ref_ok;
  logic ref_pending;

  // automatic visits
  logic [CHAINS-1:0] known;
  logic visit;
  logic [CHAIN_W-1:0] visit_chain;
  job_e visit_job;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) known[c] = i_align[c].known;
  end

  ozk_seq_timer #(
      .CHAINS(CHAINS)
  ) u_timer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_interval    (i_timer_interval),
      .i_auto_track  (i_auto_track),
      .i_auto_monitor(i_auto_monitor),
      .i_chains      (i_auto_chains),
      .i_known       (known),
      .i_bank_status (i_bank_status),
      .i_ref_pending (ref_pending),
      .o_visit       (visit),
      .o_visit_chain (visit_chain),
      .o_visit_job   (visit_job)
  );


  // step leaves
  seq_leaf_t ilc_leaf;
  logic ilc_play_start;
  logic [ILC_ITER_W-1:0] iteration;
  seq_leaf_t score_leaf;
  logic score_play_start;
  logic score_take;
  logic score_alarm;
  logic score_ref_done;
  logic decide_busy;
  logic decide_done;
  logic decide_pass;

  logic trial_busy;
  logic trial_done;
  logic trial_commit;
  logic trial_fail;
  err_e trial_err;
  phase_e trial_phase;
  logic verified;
  logic trial_low_drive;
  logic trial_single;
  logic trial_report;
  logic trial_report_candidate;
  fp32_t trial_report_err;
  fp32_t trial_report_ref;
  logic candidate_running;
  bank_op_e trial_op;
  logic trial_cap_start;
  logic trial_pass_start;
  logic trial_decide_start;
  fp32_t trial_a;
  fp32_t trial_b;
  fp32_t trial_c;
  fp32_t trial_d;

  assign candidate_running = status.trial == TRIAL_RUNNING &&
      act_sel == (status.shadow ? SEL_BANK1 : SEL_BANK0);

  ozk_seq_trial #(
      .CHAINS(CHAINS)
  ) u_trial (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (order.trial_start),
      .i_stop            (order.trial_stop),
      .i_pooled          (job_r == JOB_TRACK),
      .o_busy            (trial_busy),
      .o_done            (trial_done),
      .o_commit          (trial_commit),
      .o_fail            (trial_fail),
      .o_err             (trial_err),
      .o_phase           (trial_phase),
      .o_verified        (verified),
      .o_low_drive       (trial_low_drive),
      .i_chain           (chain_r),
      .i_log2_l          (job_log2_l),
      .i_log2_n          (job_log2_n),
      .i_tap_valid       (tap.valid),
      .i_tap_pair        (tap.pair),
      .i_peak_floor      (peak_floor),
      .i_live            (status.live),
      .i_shadow          (status.shadow),
      .i_live_restored   (live_restored),
      .i_shadow_open     (status.shadow_open),
      .i_writing         (i_fit_writing || i_fit_busy),
      .i_running         (candidate_running),
      .o_bank_op         (trial_op),
      .i_bank_op_done    (i_bank_op_done),
      .i_bank_op_ok      (i_bank_op_ok),
      .o_cap_start       (trial_cap_start),
      .o_single          (trial_single),
      .i_cap_busy        (i_cap_busy),
      .i_cap_done        (i_cap_done),
      .i_cap_fail        (i_cap_fail),
      .i_cap_err         (i_cap_err),
      .o_pass_start      (trial_pass_start),
      .i_pass_busy       (i_pass_busy),
      .i_pass_done       (i_pass_done),
      .i_pass_fail       (i_pass_fail),
      .i_pass_err        (i_pass_err),
      .i_err_norm        (i_err_norm),
      .i_ref_norm        (i_ref_norm),
      .i_live_err        (live_err),
      .i_live_ref        (live_ref),
      .o_report          (trial_report),
      .o_report_candidate(trial_report_candidate),
      .o_report_err      (trial_report_err),
      .o_report_ref      (trial_report_ref),
      .o_decide_start    (trial_decide_start),
      .o_decide_a        (trial_a),
      .o_decide_b        (trial_b),
      .o_decide_c        (trial_c),
      .o_decide_d        (trial_d),
      .i_decide_done     (decide_done),
      .i_decide_pass     (decide_pass),
      .o_noise_energy    (o_noise_energy),
      .o_bank_peak       (o_bank_peak)
  );

  // REF owner tag and parameters of the job
  ozk_seq_own #(
      .CHAINS(CHAINS)
  ) u_own (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_idle              (!job_busy),
      .i_latch             (job_latch),
      .i_job_next          (job_nxt),
      .i_chain_next        (chain_nxt),
      .i_job               (job_r),
      .i_chain             (chain_r),
      .i_in_ilc            (job_in_ilc),
      .i_end_use_ref       (job_end_use_ref),
      .i_ilc_cfg           (i_ilc_cfg),
      .i_cap_cfg           (i_cap_cfg),
      .i_solver_cfg        (i_solver_cfg),
      .i_align             (i_align),
      .i_nmse_alarm        (i_nmse_alarm),
      .i_align_fixed       (i_align_fixed),
      .o_ilc_cfg           (o_ilc_cfg),
      .o_cap_cfg           (o_cap_cfg),
      .o_solver_cfg        (o_solver_cfg),
      .o_align             (o_align),
      .o_job_iterations    (job_iterations),
      .o_job_log2_l        (job_log2_l),
      .o_job_log2_n        (job_log2_n),
      .o_job_watchdog      (job_watchdog),
      .o_job_known         (job_known),
      .o_job_alarm         (alarm_r),
      .o_estimate          (estimate_r),
      .i_align_update      (i_align_update),
      .i_auto_step         (i_auto_step),
      .i_auto_step_valid   (i_auto_step_valid),
      .o_align_update      (o_align_update),
      .i_ref_capture_start (o_cap_start && o_cap_mode == CAP_MODE_REFERENCE),
      .i_live_capture_start(o_cap_start && o_cap_mode == CAP_MODE_LIVE),
      .i_ref_done          (score_ref_done),
      .i_ref_written       (i_ref_written),
      .o_ref_ok            (ref_ok),
      .o_ref_pending       (ref_pending),
      .o_ref_locked        (o_ref_locked)
  );

  // main job sequence
  ozk_seq_job u_job (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job_cmd(i_job_cmd),
      .i_visit(visit),
      .i_visit_chain(visit_chain),
      .i_visit_job(visit_job),
      .i_job_watchdog(job_watchdog),
      .i_strobe_timeout(i_strobe_timeout),
      .i_job_known(job_known),
      .i_estimate(estimate_r),
      .i_ref_ok(ref_ok),
      .i_live_theta_valid(live_theta_valid),
      .i_live_restored(live_restored),
      .i_act_drain(act_drain),
      .o_busy(job_busy),
      .o_starting(job_starting),
      .o_ending(job_ending),
      .o_begin(job_begin),
      .o_latch(job_latch),
      .o_in_ilc(job_in_ilc),
      .o_end_use_ref(job_end_use_ref),
      .o_job_next(job_nxt),
      .o_chain_next(chain_nxt),
      .o_job(job_r),
      .o_chain(chain_r),
      .o_slot_start(slot_start_r),
      .o_bypass(bypass_r),
      .o_playing(playing_r),
      .o_result(result_r),
      .o_phase(phase),
      .o_log(log_nxt),
      .o_done(done_nxt),
      .o_error(error_nxt),
      .o_alarm(alarm_nxt),
      .o_take_live(take_live),
      .o_order(order),
      .i_ilc(ilc_leaf),
      .i_ilc_play_start(ilc_play_start),
      .i_score(score_leaf),
      .i_score_play_start(score_play_start),
      .i_score_take(score_take),
      .i_score_alarm(score_alarm),
      .i_trial(
      '{
          busy: trial_busy,
          done: trial_done,
          fail: trial_fail,
          err: trial_err,
          phase: trial_phase
      }
      ),
      .i_trial_low_drive(trial_low_drive),
      .i_trial_commit(trial_commit),
      .i_decide_busy(decide_busy),
      .o_main_op(main_op),
      .i_bank_op_done(i_bank_op_done),
      .i_bank_op_ok(i_bank_op_ok),
      .o_steer_req(o_steer_req),
      .o_cap_abort(o_cap_abort),
      .i_cap_busy(i_cap_busy),
      .i_align_busy(i_align_busy),
      .o_play_start(o_play_start),
      .o_play_source(o_play_source),
      .o_play_stop(o_play_stop),
      .i_play_active(i_play_active),
      .i_play_buffer(i_play_buffer),
      .o_pass_abort(o_pass_abort),
      .i_pass_busy(i_pass_busy),
      .i_cond_busy(i_cond_busy),
      .o_fit_start(o_fit_start),
      .o_fit_abort(o_fit_abort),
      .i_fit_busy(i_fit_busy),
      .i_fit_done(i_fit_done),
      .i_fit_fail(i_fit_fail),
      .i_fit_err(i_fit_err),
      .i_fit_phase(i_fit_phase)
  );

  // ILC and score leaves, decision and merged requests
  ozk_seq_steps u_steps (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_order             (order),
      .i_job               (job_r),
      .i_starting          (job_starting),
      .i_slot_start        (slot_start_r),
      .i_iterations        (job_iterations),
      .i_log2_l            (job_log2_l),
      .i_estimate          (estimate_r),
      .i_margin            (i_margin),
      .i_peak_tolerance    (i_peak_tolerance),
      .i_alarm             (alarm_r),
      .i_take_live         (take_live),
      .i_err_norm          (i_err_norm),
      .i_ref_norm          (i_ref_norm),
      .o_live_err          (live_err),
      .o_live_ref          (live_ref),
      .o_peak_floor        (peak_floor),
      .i_bypass_reached    (bypass_reached),
      .i_live_restored     (live_restored),
      .o_ilc               (ilc_leaf),
      .o_ilc_play_start    (ilc_play_start),
      .o_iteration         (iteration),
      .o_score             (score_leaf),
      .o_score_play_start  (score_play_start),
      .o_score_take        (score_take),
      .o_score_alarm       (score_alarm),
      .o_score_ref_done    (score_ref_done),
      .i_main_op           (main_op),
      .i_trial_op          (trial_op),
      .i_trial_cap_start   (trial_cap_start),
      .i_trial_pass_start  (trial_pass_start),
      .i_trial_single      (trial_single),
      .i_trial_decide_start(trial_decide_start),
      .i_trial_a           (trial_a),
      .i_trial_b           (trial_b),
      .i_trial_c           (trial_c),
      .i_trial_d           (trial_d),
      .o_decide_busy       (decide_busy),
      .o_decide_done       (decide_done),
      .o_decide_pass       (decide_pass),
      .o_bank_op           (o_bank_op),
      .i_steer_ready       (i_steer_ready),
      .o_cap_start         (o_cap_start),
      .o_cap_mode          (o_cap_mode),
      .o_cap_use_strobe    (o_cap_use_strobe),
      .o_cap_log2_l        (o_cap_log2_l),
      .i_cap_busy          (i_cap_busy),
      .i_cap_done          (i_cap_done),
      .i_cap_fail          (i_cap_fail),
      .i_cap_err           (i_cap_err),
      .o_align_start       (o_align_start),
      .i_align_done        (i_align_done),
      .i_align_fail        (i_align_fail),
      .i_align_err         (i_align_err),
      .i_play_new          (i_play_new),
      .i_play_buffer       (i_play_buffer),
      .o_pass_start        (o_pass_start),
      .o_pass_kind         (o_pass_kind),
      .o_pass_src          (o_pass_src),
      .o_pass_dst          (o_pass_dst),
      .o_pass_mode         (o_pass_mode),
      .o_pass_log2_l       (o_pass_log2_l),
      .i_pass_busy         (i_pass_busy),
      .i_pass_done         (i_pass_done),
      .i_pass_fail         (i_pass_fail),
      .i_pass_err          (i_pass_err),
      .o_gram_start        (o_gram_start),
      .o_fit_mode          (o_fit_mode),
      .o_fit_rhs_mem       (o_fit_rhs_mem)
  );

  // status, log and NMSE outputs
  ozk_seq_report #(
      .CHAINS(CHAINS)
  ) u_report (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_busy                  (job_busy),
      .i_starting              (job_starting),
      .i_ending                (job_ending),
      .i_begin                 (job_begin),
      .i_job                   (job_r),
      .i_chain                 (chain_r),
      .i_phase                 (phase),
      .i_result                (result_r),
      .i_iteration             (iteration),
      .i_playing               (playing_r),
      .i_log                   (log_nxt),
      .i_done                  (done_nxt),
      .i_error                 (error_nxt),
      .i_alarm                 (alarm_nxt),
      .i_take_live             (take_live),
      .i_err_norm              (i_err_norm),
      .i_ref_norm              (i_ref_norm),
      .i_trial_report          (trial_report),
      .i_trial_report_candidate(trial_report_candidate),
      .i_trial_report_err      (trial_report_err),
      .i_trial_report_ref      (trial_report_ref),
      .o_job_status            (o_job_status),
      .o_log                   (o_log),
      .o_job_done              (o_job_done),
      .o_job_error             (o_job_error),
      .o_nmse_alarm            (o_nmse_alarm),
      .o_nmse                  (o_nmse),
      .o_orx_steer             (o_orx_steer),
      .o_src_play              (o_src_play)
  );

  assign o_job_busy = job_busy;
  assign o_job_chain = chain_r;
  assign o_job_bypass = bypass_r;
  assign o_cap_log2_n = job_log2_n;
  assign o_pass_iteration = iteration;

`ifndef SYNTHESIS
  logic bank_op_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bank_op_pending_r <= 1'b0;
    else bank_op_pending_r <= o_bank_op != BANK_OP_NONE;
  end

  a_commit_verified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_COMMIT |-> verified && status.trial == TRIAL_RUNNING);

  a_trial_not_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_TRIAL |-> !i_fit_writing && !i_fit_busy);

  a_one_bank_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op != BANK_OP_NONE |-> !bank_op_pending_r);

  a_bank_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_op_pending_r |-> i_bank_op_done);
`endif

endmodule
