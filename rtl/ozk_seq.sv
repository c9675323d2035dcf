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

  // unwind bound in clocks, on top of the capture watchdog and the strobe timeout
  localparam int UNWIND_BOUND = 65536;

  typedef enum logic [4:0] {
    ST_IDLE         = 5'd0,
    ST_START        = 5'd1,
    ST_CLAIM        = 5'd2,
    ST_CLAIM_WAIT   = 5'd3,
    ST_SCORE        = 5'd4,
    ST_ILC          = 5'd5,
    ST_FIT_WAIT     = 5'd6,
    ST_BUILT        = 5'd7,
    ST_BUILT_WAIT   = 5'd8,
    ST_TRIAL        = 5'd9,
    ST_UNWIND       = 5'd10,
    ST_ABORT_OP     = 5'd11,
    ST_ABORT_WAIT   = 5'd12,
    ST_RESTORE      = 5'd13,
    ST_RELEASE      = 5'd14,
    ST_RELEASE_WAIT = 5'd15,
    ST_END          = 5'd16
  } state_e;

  state_e state_r, state_nxt;

  // job registers
  job_e job_r, job_nxt;
  logic [CHAIN_W-1:0] chain_r, chain_nxt;
  logic use_ref_r, use_ref_nxt;
  logic slot_start_r, slot_start_nxt;
  logic auto_r, auto_nxt;
  logic abort_r, abort_nxt;
  err_e result_r, result_nxt;
  logic [31:0] clocks_r;
  logic bypass_r, bypass_nxt;
  logic playing_r, playing_nxt;
  logic replay_r, replay_nxt;
  logic pass_abort_r;
  logic [31:0] unwind_clocks_r;

  logic [3:0] job_iterations;
  logic [2:0] job_log2_l;
  logic [3:0] job_log2_n;
  logic [31:0] job_watchdog;
  logic job_known;
  logic estimate_r;
  fp32_t alarm_r;
  fp32_t margin_fp_r;
  logic [15:0] peak_floor_r;

  fp32_t live_err_r, live_ref_r;
  logic take_live;

  // answers of the fit, which can arrive while the main sequence is elsewhere
  logic fit_done_r;
  logic fit_fail_r;
  err_e fit_err_r;
  phase_e fit_phase_r;

  log_entry_t log_nxt;
  logic done_nxt, error_nxt;
  logic alarm_nxt;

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
      .i_valid(state_r == ST_START),
      .i_data ({1'b0, i_margin}),
      .i_scale('0),
      .o_valid(margin_valid),
      .o_data (margin_fp)
  );

  // iterations and trial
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

  logic trial_start;
  logic trial_stop;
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

  assign candidate_running = status.trial == TRIAL_RUNNING &&
      act_sel == (status.shadow ? SEL_BANK1 : SEL_BANK0);

  ozk_seq_trial #(
      .CHAINS(CHAINS)
  ) u_trial (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (trial_start),
      .i_stop            (trial_stop),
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
      .i_peak_floor      (peak_floor_r),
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
      .i_live_err        (live_err_r),
      .i_live_ref        (live_ref_r),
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
      .i_decide_pass     (decide_pass)
  );

  // capture-and-score steps
  logic score_start;
  seq_step_e score_step;
  seq_step_e step_r;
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

  // REF owner tag and parameters of the job
  ozk_seq_own #(
      .CHAINS(CHAINS)
  ) u_own (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_idle              (state_r == ST_IDLE),
      .i_latch             (state_nxt == ST_START && (state_r == ST_IDLE || auto_r)),
      .i_job_next          (job_nxt),
      .i_chain_next        (chain_nxt),
      .i_job               (job_r),
      .i_chain             (chain_r),
      .i_in_ilc            (state_r == ST_ILC),
      .i_end_use_ref       (state_r == ST_END && use_ref_r),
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

  // job sequence
  logic cmd_new;
  logic cmd_abort;
  logic safe_point;
  logic observes;
  logic live_job;
  bank_op_e main_op;

  assign cmd_new   = i_job_cmd.valid && i_job_cmd.job != JOB_ABORT;
  assign cmd_abort = i_job_cmd.valid && i_job_cmd.job == JOB_ABORT;
  assign observes  = job_r != JOB_REF_CAPTURE;
  assign live_job  = job_r == JOB_TRACK || job_r == JOB_MONITOR;

  always_comb begin
    case (state_r)
      ST_IDLE, ST_START, ST_CLAIM_WAIT, ST_BUILT_WAIT, ST_UNWIND, ST_ABORT_OP, ST_ABORT_WAIT,
          ST_RESTORE, ST_RELEASE, ST_RELEASE_WAIT, ST_END:
      safe_point = 1'b0;
      default: safe_point = 1'b1;
    endcase
  end

  function automatic phase_e state_phase(state_e state, job_e job);
    case (state)
      ST_CLAIM, ST_CLAIM_WAIT: return job == JOB_TRACK ? PHASE_CAPTURE : PHASE_REF;
      ST_BUILT, ST_BUILT_WAIT: return PHASE_LUT;
      ST_UNWIND, ST_ABORT_OP, ST_ABORT_WAIT, ST_RESTORE, ST_RELEASE, ST_RELEASE_WAIT, ST_END:
      return PHASE_RESTORE;
      default: return PHASE_IDLE;
    endcase
  endfunction

  phase_e phase;

  always_comb begin
    case (state_r)
      ST_ILC: phase = ilc_phase;
      ST_FIT_WAIT: phase = i_fit_phase;
      ST_TRIAL: phase = trial_phase;
      ST_SCORE: phase = score_phase;
      default: phase = state_phase(state_r, job_r);
    endcase
  end

  always_comb begin
    logic   failing;
    err_e   fail_code;
    phase_e fail_phase;

    state_nxt = state_r;
    job_nxt = job_r;
    chain_nxt = chain_r;
    use_ref_nxt = use_ref_r;
    slot_start_nxt = slot_start_r;
    auto_nxt = auto_r;
    abort_nxt = abort_r || (cmd_abort && state_r != ST_IDLE);
    result_nxt = result_r;
    bypass_nxt = bypass_r;
    playing_nxt = playing_r;
    replay_nxt = replay_r;
    log_nxt = '0;
    done_nxt = 1'b0;
    error_nxt = 1'b0;
    alarm_nxt = 1'b0;
    take_live = score_take;
    score_start = 1'b0;
    score_step = STEP_REF;
    score_stop = 1'b0;
    ilc_start = 1'b0;
    ilc_stop = 1'b0;
    trial_start = 1'b0;
    trial_stop = 1'b0;

    main_op = BANK_OP_NONE;
    o_steer_req = 1'b0;
    o_cap_abort = 1'b0;
    o_play_start = ilc_play_start || score_play_start;
    o_play_source = score_play_start ? CAP_MEM_REF : CAP_MEM_PLAY0;
    o_play_stop = 1'b0;
    o_fit_start = 1'b0;
    o_fit_abort = 1'b0;

    failing = 1'b0;
    fail_code = ERR_NONE;
    fail_phase = phase;

    case (state_r)
      ST_IDLE: begin
        abort_nxt   = 1'b0;
        bypass_nxt  = 1'b0;
        playing_nxt = 1'b0;
        replay_nxt  = 1'b0;
        if (cmd_new) begin
          state_nxt = ST_START;
          job_nxt = i_job_cmd.job;
          chain_nxt = i_job_cmd.chain;
          use_ref_nxt = i_job_cmd.use_ref;
          slot_start_nxt = i_job_cmd.slot_start;
          auto_nxt = 1'b0;
        end else if (visit) begin
          state_nxt = ST_START;
          job_nxt = visit_job;
          chain_nxt = visit_chain;
          use_ref_nxt = 1'b0;
          slot_start_nxt = 1'b0;
          auto_nxt = 1'b1;
        end
        if (state_nxt == ST_START) result_nxt = ERR_NONE;
      end

      // A command written on the clock an automatic visit started replaces it.
      ST_START: begin
        o_steer_req = observes;
        if (auto_r && cmd_new) begin
          job_nxt = i_job_cmd.job;
          chain_nxt = i_job_cmd.chain;
          use_ref_nxt = i_job_cmd.use_ref;
          slot_start_nxt = i_job_cmd.slot_start;
          auto_nxt = 1'b0;
        end else if (auto_r && cmd_abort) begin
          abort_nxt = 1'b0;
          state_nxt = ST_IDLE;
        end else begin
          case (job_r)
            JOB_REF_CAPTURE: begin
              score_start = 1'b1;
              score_step  = STEP_REF;
            end
            JOB_IDENTIFY, JOB_VERIFY: begin
              if (!job_known && !estimate_r) begin
                failing = 1'b1;
                fail_code = ERR_NO_ALIGNMENT;
                fail_phase = PHASE_ALIGN;
              end else if (use_ref_r && !ref_ok) begin
                failing = 1'b1;
                fail_code = ERR_NO_REF;
                fail_phase = PHASE_REF;
              end else begin
                state_nxt = ST_CLAIM;
              end
            end
            JOB_TRACK: begin
              if (!job_known) begin
                failing = 1'b1;
                fail_code = ERR_NO_ALIGNMENT;
                fail_phase = PHASE_ALIGN;
              end else if (!live_theta_valid) begin
                failing = 1'b1;
                fail_code = ERR_NO_COMMITTED;
                fail_phase = PHASE_IDLE;
              end else begin
                state_nxt = ST_CLAIM;
              end
            end
            JOB_MONITOR: begin
              if (!job_known) begin
                failing = 1'b1;
                fail_code = ERR_NO_ALIGNMENT;
                fail_phase = PHASE_ALIGN;
              end else begin
                score_start = 1'b1;
                score_step  = STEP_LIVE;
              end
            end
            default: state_nxt = ST_END;
          endcase
        end
      end

      // shadow bank
      ST_CLAIM: begin
        main_op   = job_r == JOB_VERIFY ? BANK_OP_ADOPT : BANK_OP_CLAIM;
        state_nxt = ST_CLAIM_WAIT;
      end

      ST_CLAIM_WAIT: begin
        if (i_bank_op_done) begin
          if (!i_bank_op_ok) begin
            failing   = 1'b1;
            fail_code = ERR_OWNED_STORE;
          end else if (job_r == JOB_TRACK) begin
            score_start = 1'b1;
            score_step  = STEP_LIVE;
          end else if (!use_ref_r) begin
            score_start = 1'b1;
            score_step  = STEP_REF;
          end else if (job_r == JOB_IDENTIFY) begin
            ilc_start = 1'b1;
            state_nxt = ST_ILC;
          end else begin
            score_start = 1'b1;
            score_step  = STEP_BASELINE;
          end
        end
      end

      // reference, baseline or live capture with its NMSE or tracking pass
      ST_SCORE: begin
        if (score_fail) begin
          failing    = 1'b1;
          fail_code  = score_err;
          fail_phase = score_phase;
        end else if (score_done) begin
          case (step_r)
            STEP_REF: begin
              case (job_r)
                JOB_IDENTIFY: begin
                  ilc_start = 1'b1;
                  state_nxt = ST_ILC;
                end
                JOB_VERIFY: begin
                  score_start = 1'b1;
                  score_step  = STEP_BASELINE;
                end
                default: state_nxt = ST_RESTORE;
              endcase
            end
            STEP_BASELINE: begin
              if (job_r == JOB_IDENTIFY) begin
                state_nxt = ST_FIT_WAIT;
              end else begin
                trial_start = 1'b1;
                state_nxt   = ST_TRIAL;
              end
            end
            default: begin
              o_fit_start = job_r == JOB_TRACK;
              alarm_nxt   = score_alarm;
              state_nxt   = job_r == JOB_TRACK ? ST_FIT_WAIT : ST_RESTORE;
            end
          endcase
        end
      end

      // init pass and K iterations, with the chain held in bypass
      ST_ILC: begin
        if (ilc_fail) begin
          failing   = 1'b1;
          fail_code = ilc_err;
        end else if (ilc_done) begin
          score_start = 1'b1;
          score_step  = STEP_BASELINE;
        end
      end

      // fit done, the candidate is marked as built from its theta
      ST_FIT_WAIT: begin
        if (fit_done_r) state_nxt = ST_BUILT;
      end

      ST_BUILT: begin
        main_op   = BANK_OP_BUILT;
        state_nxt = ST_BUILT_WAIT;
      end

      ST_BUILT_WAIT: begin
        if (i_bank_op_done) begin
          if (i_bank_op_ok) begin
            trial_start = 1'b1;
            state_nxt   = ST_TRIAL;
          end else begin
            failing   = 1'b1;
            fail_code = ERR_OWNED_STORE;
          end
        end
      end

      // trial swap, verification capture and decision
      ST_TRIAL: begin
        if (trial_fail) begin
          failing   = 1'b1;
          fail_code = trial_err;
        end else if (trial_done) begin
          if (trial_low_drive) begin
            result_nxt = ERR_LOW_DRIVE;
            log_nxt = '{valid: 1'b1, code: ERR_LOW_DRIVE, chain: chain_r, phase: PHASE_DECIDE};
          end else if (!trial_commit) begin
            result_nxt = ERR_NOT_BETTER;
          end
          state_nxt = ST_RESTORE;
        end
      end

      // stop every unit, then withdraw or roll back the trial
      ST_UNWIND: begin
        ilc_stop = 1'b1;
        trial_stop = 1'b1;
        score_stop = 1'b1;
        o_cap_abort = i_cap_busy;
        o_fit_abort = 1'b1;
        if (!ilc_busy && !trial_busy && !score_busy && !i_cap_busy && !i_pass_busy &&
            !i_cond_busy && !i_fit_busy && !decide_busy && !i_align_busy) begin
          state_nxt = ST_ABORT_OP;
        end
      end

      ST_ABORT_OP: begin
        main_op   = BANK_OP_ABORT;
        state_nxt = ST_ABORT_WAIT;
      end

      ST_ABORT_WAIT: begin
        if (i_bank_op_done) state_nxt = ST_RESTORE;
      end

      // The source goes back to traffic only once the final flip is acknowledged,
      // because the playback supplies the frame strobes until then. A playback
      // stopped by the unwind is started again once, so its first pair is the
      // strobe of the flip that is armed by then.
      ST_RESTORE: begin
        bypass_nxt = 1'b0;
        if (playing_r && !i_play_active && !replay_r && !bypass_r && !live_restored) begin
          o_play_start = 1'b1;
          o_play_source = i_play_buffer;
          replay_nxt = 1'b1;
        end
        if (live_restored && !bypass_r) begin
          o_play_stop = playing_r;
          playing_nxt = 1'b0;
          state_nxt   = ST_RELEASE;
        end
      end

      ST_RELEASE: begin
        main_op   = BANK_OP_RELEASE;
        state_nxt = ST_RELEASE_WAIT;
      end

      ST_RELEASE_WAIT: begin
        if (i_bank_op_done) state_nxt = ST_END;
      end

      // Pairs of the old selection leave the actuator before the job ends, so
      // the shadow bank takes APB writes as soon as the interrupt is seen.
      ST_END: begin
        if (!act_drain) begin
          done_nxt  = result_r == ERR_NONE;
          error_nxt = result_r != ERR_NONE;
          state_nxt = ST_IDLE;
        end
      end

      default: state_nxt = ST_IDLE;
    endcase

    // failures of the fit running beside the main sequence, and ABORT
    if (!failing && safe_point && fit_fail_r) begin
      failing = 1'b1;
      fail_code = fit_err_r;
      fail_phase = fit_phase_r;
    end
    if (!failing && safe_point && abort_r) begin
      failing   = 1'b1;
      fail_code = ERR_ABORTED;
    end

    if (!failing && !log_nxt.valid && cmd_new && state_r != ST_IDLE &&
        !(state_r == ST_START && auto_r)) begin
      log_nxt = '{valid: 1'b1, code: ERR_BUSY, chain: i_job_cmd.chain, phase: phase};
    end

    if (failing) begin
      bypass_nxt = bypass_r;
      playing_nxt = playing_r;
      result_nxt = fail_code;
      log_nxt = '{valid: 1'b1, code: fail_code, chain: chain_r, phase: fail_phase};
      state_nxt = ST_UNWIND;
      ilc_start = 1'b0;
      trial_start = 1'b0;
      main_op = BANK_OP_NONE;
      score_start = 1'b0;
      o_play_start = 1'b0;
      o_fit_start = 1'b0;
      take_live = 1'b0;
    end

    // the iterations play u(k) with the chain held in bypass, and the
    // baseline plays yd through the live set with the fit beside it
    if (o_play_start && ilc_play_start) begin
      bypass_nxt  = 1'b1;
      playing_nxt = 1'b1;
    end
    if (o_play_start && score_play_start) begin
      bypass_nxt  = 1'b0;
      playing_nxt = 1'b1;
      o_fit_start = job_r == JOB_IDENTIFY;
    end
    if (score_start) state_nxt = ST_SCORE;
  end

  // requests of the main sequence and of the two leaves, never at once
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      job_r <= JOB_NONE;
      chain_r <= '0;
      use_ref_r <= 1'b0;
      slot_start_r <= 1'b0;
      auto_r <= 1'b0;
      abort_r <= 1'b0;
      result_r <= ERR_NONE;
      clocks_r <= '0;
      bypass_r <= 1'b0;
      playing_r <= 1'b0;
      replay_r <= 1'b0;
      pass_abort_r <= 1'b0;
      step_r <= STEP_REF;
      unwind_clocks_r <= '0;
      fit_done_r <= 1'b0;
      fit_fail_r <= 1'b0;
      fit_err_r <= ERR_NONE;
      fit_phase_r <= PHASE_IDLE;
      o_log <= '0;
      o_job_done <= 1'b0;
      o_job_error <= 1'b0;
      o_nmse_alarm <= 1'b0;
      o_nmse <= '0;
    end else begin
      state_r <= state_nxt;
      job_r <= job_nxt;
      chain_r <= chain_nxt;
      use_ref_r <= use_ref_nxt;
      slot_start_r <= slot_start_nxt;
      auto_r <= auto_nxt;
      abort_r <= abort_nxt;
      result_r <= result_nxt;
      bypass_r <= bypass_nxt;
      playing_r <= playing_nxt;
      replay_r <= replay_nxt;
      if (score_start) step_r <= score_step;
      pass_abort_r <= state_nxt == ST_UNWIND && state_r != ST_UNWIND;
      o_log <= log_nxt;
      o_job_done <= done_nxt;
      o_job_error <= error_nxt;
      o_nmse_alarm <= alarm_nxt;

      if (state_r == ST_IDLE && state_nxt == ST_START) begin
        clocks_r <= 32'd1;
      end else if (state_r != ST_IDLE && clocks_r != '1) begin
        clocks_r <= clocks_r + 1'b1;
      end

      if (state_r == ST_IDLE) begin
        unwind_clocks_r <= '0;
      end else if (state_r == ST_UNWIND || unwind_clocks_r != '0) begin
        unwind_clocks_r <= unwind_clocks_r + 1'b1;
      end

      if (state_r == ST_IDLE || o_fit_start) begin
        fit_done_r <= 1'b0;
        fit_fail_r <= 1'b0;
      end else begin
        if (i_fit_done) fit_done_r <= 1'b1;
        if (i_fit_fail) fit_fail_r <= 1'b1;
      end
      if (i_fit_fail && !fit_fail_r) begin
        fit_err_r   <= i_fit_err;
        fit_phase_r <= i_fit_phase;
      end

      o_nmse <= '0;
      if (take_live) begin
        o_nmse.valid <= 1'b1;
        o_nmse.chain <= chain_r;
        o_nmse.candidate <= 1'b0;
        o_nmse.error_norm <= i_err_norm;
        o_nmse.reference_norm <= i_ref_norm;
      end else if (trial_report) begin
        o_nmse.valid <= 1'b1;
        o_nmse.chain <= chain_r;
        o_nmse.candidate <= trial_report_candidate;
        o_nmse.error_norm <= trial_report_err;
        o_nmse.reference_norm <= trial_report_ref;
      end
    end
  end

  // decision operands
  always_ff @(posedge i_clk) begin
    if (margin_valid) margin_fp_r <= margin_fp;
    if (state_r == ST_START) peak_floor_r <= i_peak_tolerance;
    if (take_live) begin
      live_err_r <= i_err_norm;
      live_ref_r <= i_ref_norm;
    end
  end

  // outputs
  // The unwind stops the ILC engine on its first clock, so a running pass and
  // the playback end at once. The read stream of the pass still runs out.
  assign o_pass_abort = pass_abort_r;

  assign o_job_busy   = state_r != ST_IDLE;
  assign o_job_chain  = chain_r;
  assign o_job_bypass = bypass_r;

  always_comb begin
    o_src_play = '0;
    for (int c = 0; c < CHAINS; c++) begin
      o_src_play[c] = playing_r && chain_r == CHAIN_W'(c);
    end
  end

  assign o_orx_steer.valid = state_r != ST_IDLE && observes;
  assign o_orx_steer.chain = chain_r;
  assign o_cap_log2_n = job_log2_n;
  assign o_pass_iteration = iteration;

  always_comb begin
    o_job_status = '0;
    o_job_status.busy = state_r != ST_IDLE;
    o_job_status.job = job_r;
    o_job_status.chain = chain_r;
    o_job_status.phase = phase;
    o_job_status.result = result_r;
    o_job_status.iteration = iteration;
    o_job_status.clocks = clocks_r;
  end

`ifndef SYNTHESIS
  logic bank_op_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bank_op_pending_r <= 1'b0;
    else bank_op_pending_r <= o_bank_op != BANK_OP_NONE;
  end

  a_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_IDLE && state_nxt == ST_START |-> state_r == ST_START);

  a_job_ends_with_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_job_busy
  ) && !$past(
      state_r == ST_START
  ) |-> o_job_done ^ o_job_error);

  a_answer_only_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_done || o_job_error |-> $past(
      state_r == ST_END
  ));

  a_unwind_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unwind_clocks_r <= UNWIND_BOUND + job_watchdog + i_strobe_timeout);

  a_commit_verified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_COMMIT |-> verified && status.trial == TRIAL_RUNNING);

  a_trial_not_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op == BANK_OP_TRIAL |-> !i_fit_writing && !i_fit_busy);

  a_one_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {main_op != BANK_OP_NONE, trial_op != BANK_OP_NONE}
  ) && $onehot0(
      {score_cap_start, ilc_cap_start, trial_cap_start}
  ) && $onehot0(
      {score_pass_start, ilc_pass_start, trial_pass_start}
  ));

  a_one_bank_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_op != BANK_OP_NONE |-> !bank_op_pending_r);

  a_bank_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_op_pending_r |-> i_bank_op_done);

  a_playback_to_traffic_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      playing_r
  ) |-> $past(
      live_restored
  ));
`endif

endmodule
