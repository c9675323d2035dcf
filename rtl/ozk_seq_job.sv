module ozk_seq_job
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // commands and automatic visits
    input job_cmd_t i_job_cmd,
    input logic i_visit,
    input logic [CHAIN_W-1:0] i_visit_chain,
    input job_e i_visit_job,
    input logic [31:0] i_job_watchdog,
    input logic [31:0] i_strobe_timeout,

    // job parameters and the state of the job's chain
    input logic i_job_known,
    input logic i_estimate,
    input logic i_ref_ok,
    input logic i_live_theta_valid,
    input logic i_live_restored,
    input logic i_act_drain,

    // job state
    output logic o_busy,
    output logic o_starting,
    output logic o_ending,
    output logic o_begin,
    output logic o_latch,
    output logic o_in_ilc,
    output logic o_end_use_ref,
    output job_e o_job_next,
    output logic [CHAIN_W-1:0] o_chain_next,
    output job_e o_job,
    output logic [CHAIN_W-1:0] o_chain,
    output logic o_slot_start,
    output logic o_bypass,
    output logic o_playing,
    output err_e o_result,
    output phase_e o_phase,
    output log_entry_t o_log,
    output logic o_done,
    output logic o_error,
    output logic o_alarm,
    output logic o_take_live,

    // step leaves
    output seq_order_t o_order,
    input seq_leaf_t i_ilc,
    input logic i_ilc_play_start,
    input seq_leaf_t i_score,
    input logic i_score_play_start,
    input logic i_score_take,
    input logic i_score_alarm,
    input seq_leaf_t i_trial,
    input logic i_trial_low_drive,
    input logic i_trial_commit,
    input logic i_decide_busy,

    // bank manager
    output bank_op_e o_main_op,
    input logic i_bank_op_done,
    input logic i_bank_op_ok,

    // observation unit, ILC engine and fit
    output logic o_steer_req,
    output logic o_cap_abort,
    input logic i_cap_busy,
    input logic i_align_busy,
    output logic o_play_start,
    output cap_mem_e o_play_source,
    output logic o_play_stop,
    input logic i_play_active,
    input cap_mem_e i_play_buffer,
    output logic o_pass_abort,
    input logic i_pass_busy,
    input logic i_cond_busy,
    output logic o_fit_start,
    output logic o_fit_abort,
    input logic i_fit_busy,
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
  logic stop_sent_r, stop_sent_nxt;
  err_e result_r, result_nxt;
  logic bypass_r, bypass_nxt;
  logic playing_r, playing_nxt;
  logic replay_r, replay_nxt;
  logic pass_abort_r;
  logic [31:0] unwind_clocks_r;

  // answers of the fit, which can arrive while the main sequence is elsewhere
  logic fit_done_r;
  logic fit_fail_r;
  err_e fit_err_r;
  phase_e fit_phase_r;

  log_entry_t log_nxt;
  logic done_nxt, error_nxt;
  logic alarm_nxt;

  seq_step_e step_r;
  logic score_start;
  seq_step_e score_step;
  logic score_stop;
  logic ilc_start;
  logic ilc_stop;
  logic trial_start;
  logic trial_stop;

  // job sequence
  logic cmd_new;
  logic cmd_abort;
  logic safe_point;
  logic observes;

  assign cmd_new   = i_job_cmd.valid && i_job_cmd.job != JOB_ABORT;
  assign cmd_abort = i_job_cmd.valid && i_job_cmd.job == JOB_ABORT;
  assign observes  = job_r != JOB_REF_CAPTURE;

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
      ST_ILC: phase = i_ilc.phase;
      ST_FIT_WAIT: phase = i_fit_phase;
      ST_TRIAL: phase = i_trial.phase;
      ST_SCORE: phase = i_score.phase;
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
    stop_sent_nxt = stop_sent_r;
    result_nxt = result_r;
    bypass_nxt = bypass_r;
    playing_nxt = playing_r;
    replay_nxt = replay_r;
    log_nxt = '0;
    done_nxt = 1'b0;
    error_nxt = 1'b0;
    alarm_nxt = 1'b0;
    o_take_live = i_score_take;
    score_start = 1'b0;
    score_step = STEP_REF;
    score_stop = 1'b0;
    ilc_start = 1'b0;
    ilc_stop = 1'b0;
    trial_start = 1'b0;
    trial_stop = 1'b0;

    o_main_op = BANK_OP_NONE;
    o_steer_req = 1'b0;
    o_cap_abort = 1'b0;
    o_play_start = i_ilc_play_start || i_score_play_start;
    o_play_source = i_score_play_start ? CAP_MEM_REF : CAP_MEM_PLAY0;
    o_play_stop = 1'b0;
    o_fit_start = 1'b0;
    o_fit_abort = 1'b0;

    failing = 1'b0;
    fail_code = ERR_NONE;
    fail_phase = phase;

    case (state_r)
      ST_IDLE: begin
        abort_nxt = 1'b0;
        stop_sent_nxt = 1'b0;
        bypass_nxt = 1'b0;
        playing_nxt = 1'b0;
        replay_nxt = 1'b0;
        if (cmd_new) begin
          state_nxt = ST_START;
          job_nxt = i_job_cmd.job;
          chain_nxt = i_job_cmd.chain;
          use_ref_nxt = i_job_cmd.use_ref;
          slot_start_nxt = i_job_cmd.slot_start;
          auto_nxt = 1'b0;
        end else if (i_visit) begin
          state_nxt = ST_START;
          job_nxt = i_visit_job;
          chain_nxt = i_visit_chain;
          use_ref_nxt = 1'b0;
          slot_start_nxt = 1'b0;
          auto_nxt = 1'b1;
        end
        if (state_nxt == ST_START) result_nxt = ERR_NONE;
      end

      // A command written on the clock an automatic i_visit started replaces it.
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
              if (!i_job_known && !i_estimate) begin
                failing = 1'b1;
                fail_code = ERR_NO_ALIGNMENT;
                fail_phase = PHASE_ALIGN;
              end else if (use_ref_r && !i_ref_ok) begin
                failing = 1'b1;
                fail_code = ERR_NO_REF;
                fail_phase = PHASE_REF;
              end else begin
                state_nxt = ST_CLAIM;
              end
            end
            JOB_TRACK: begin
              if (!i_job_known) begin
                failing = 1'b1;
                fail_code = ERR_NO_ALIGNMENT;
                fail_phase = PHASE_ALIGN;
              end else if (!i_live_theta_valid) begin
                failing = 1'b1;
                fail_code = ERR_NO_COMMITTED;
                fail_phase = PHASE_IDLE;
              end else begin
                state_nxt = ST_CLAIM;
              end
            end
            JOB_MONITOR: begin
              if (!i_job_known) begin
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
        o_main_op = job_r == JOB_VERIFY ? BANK_OP_ADOPT : BANK_OP_CLAIM;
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
        if (i_score.fail) begin
          failing    = 1'b1;
          fail_code  = i_score.err;
          fail_phase = i_score.phase;
        end else if (i_score.done) begin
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
              alarm_nxt   = i_score_alarm;
              state_nxt   = job_r == JOB_TRACK ? ST_FIT_WAIT : ST_RESTORE;
            end
          endcase
        end
      end

      // init pass and K iterations, with the chain held in bypass
      ST_ILC: begin
        if (i_ilc.fail) begin
          failing   = 1'b1;
          fail_code = i_ilc.err;
        end else if (i_ilc.done) begin
          score_start = 1'b1;
          score_step  = STEP_BASELINE;
        end
      end

      // fit done, the candidate is marked as built from its theta
      ST_FIT_WAIT: begin
        if (fit_done_r) state_nxt = ST_BUILT;
      end

      ST_BUILT: begin
        o_main_op = BANK_OP_BUILT;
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
        if (i_trial.fail) begin
          failing   = 1'b1;
          fail_code = i_trial.err;
        end else if (i_trial.done) begin
          if (i_trial_low_drive) begin
            result_nxt = ERR_LOW_DRIVE;
            log_nxt = '{valid: 1'b1, code: ERR_LOW_DRIVE, chain: chain_r, phase: PHASE_DECIDE};
          end else if (!i_trial_commit) begin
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
        if (!i_ilc.busy && !i_trial.busy && !i_score.busy && !i_cap_busy && !i_pass_busy &&
            !i_cond_busy && !i_fit_busy && !i_decide_busy && !i_align_busy) begin
          state_nxt = ST_ABORT_OP;
        end
      end

      ST_ABORT_OP: begin
        o_main_op = BANK_OP_STOP;
        stop_sent_nxt = 1'b1;
        state_nxt = ST_ABORT_WAIT;
      end

      ST_ABORT_WAIT: begin
        if (i_bank_op_done) state_nxt = ST_RESTORE;
      end

      // The source goes back to traffic only once the final flip is acknowledged,
      // because the playback supplies the frame strobes until then. A playback
      // stopped by the unwind is started again once, so its first pair is the
      // strobe of the flip that is armed by then. An ABORT that finds a rollback
      // still waiting for its strobe stops it, so the flip back applies at once.
      ST_RESTORE: begin
        bypass_nxt = 1'b0;
        if (abort_r && !stop_sent_r && !i_live_restored) begin
          o_main_op = BANK_OP_STOP;
          stop_sent_nxt = 1'b1;
        end
        if (playing_r && !i_play_active && !replay_r && !bypass_r && !i_live_restored) begin
          o_play_start = 1'b1;
          o_play_source = i_play_buffer;
          replay_nxt = 1'b1;
        end
        if (i_live_restored && !bypass_r) begin
          o_play_stop = playing_r;
          playing_nxt = 1'b0;
          state_nxt   = ST_RELEASE;
        end
      end

      ST_RELEASE: begin
        o_main_op = BANK_OP_RELEASE;
        state_nxt = ST_RELEASE_WAIT;
      end

      ST_RELEASE_WAIT: begin
        if (i_bank_op_done) state_nxt = ST_END;
      end

      // Pairs of the old selection leave the actuator before the job ends, so
      // the shadow bank takes APB writes as soon as the interrupt is seen.
      ST_END: begin
        if (!i_act_drain) begin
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
      o_main_op = BANK_OP_NONE;
      score_start = 1'b0;
      o_play_start = 1'b0;
      o_fit_start = 1'b0;
      o_take_live = 1'b0;
    end

    // the iterations play u(k) with the chain held in bypass, and the
    // baseline plays yd through the live set with the fit beside it
    if (o_play_start && i_ilc_play_start) begin
      bypass_nxt  = 1'b1;
      playing_nxt = 1'b1;
    end
    if (o_play_start && i_score_play_start) begin
      bypass_nxt  = 1'b0;
      playing_nxt = 1'b1;
      o_fit_start = job_r == JOB_IDENTIFY;
    end
    if (score_start) state_nxt = ST_SCORE;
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
      stop_sent_r <= 1'b0;
      result_r <= ERR_NONE;
      bypass_r <= 1'b0;
      playing_r <= 1'b0;
      replay_r <= 1'b0;
      pass_abort_r <= 1'b0;
      step_r <= STEP_REF;
      fit_done_r <= 1'b0;
      fit_fail_r <= 1'b0;
      fit_err_r <= ERR_NONE;
      fit_phase_r <= PHASE_IDLE;
      unwind_clocks_r <= '0;
    end else begin
      state_r <= state_nxt;
      job_r <= job_nxt;
      chain_r <= chain_nxt;
      use_ref_r <= use_ref_nxt;
      slot_start_r <= slot_start_nxt;
      auto_r <= auto_nxt;
      abort_r <= abort_nxt;
      stop_sent_r <= stop_sent_nxt;
      result_r <= result_nxt;
      bypass_r <= bypass_nxt;
      playing_r <= playing_nxt;
      replay_r <= replay_nxt;
      if (score_start) step_r <= score_step;
      pass_abort_r <= state_nxt == ST_UNWIND && state_r != ST_UNWIND;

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
    end
  end

  // The unwind stops the ILC engine on its first clock, so a running pass and
  // the playback end at once. The read stream of the pass still runs out.
  assign o_pass_abort = pass_abort_r;

  assign o_busy = state_r != ST_IDLE;
  assign o_starting = state_r == ST_START;
  assign o_ending = state_r == ST_END;
  assign o_begin = state_r == ST_IDLE && state_nxt == ST_START;
  assign o_latch = state_nxt == ST_START && (state_r == ST_IDLE || auto_r);
  assign o_in_ilc = state_r == ST_ILC;
  assign o_end_use_ref = state_r == ST_END && use_ref_r;
  assign o_job_next = job_nxt;
  assign o_chain_next = chain_nxt;
  assign o_job = job_r;
  assign o_chain = chain_r;
  assign o_slot_start = slot_start_r;
  assign o_bypass = bypass_r;
  assign o_playing = playing_r;
  assign o_result = result_r;
  assign o_phase = phase;
  assign o_log = log_nxt;
  assign o_done = done_nxt;
  assign o_error = error_nxt;
  assign o_alarm = alarm_nxt;

  always_comb begin
    o_order.ilc_start = ilc_start;
    o_order.ilc_stop = ilc_stop;
    o_order.score_start = score_start;
    o_order.score_step = score_step;
    o_order.score_stop = score_stop;
    o_order.trial_start = trial_start;
    o_order.trial_stop = trial_stop;
  end

`ifndef SYNTHESIS
  // low in the first clock out of reset, whose $past values predate the reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  a_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_IDLE && state_nxt == ST_START |-> state_r == ST_START);

  a_unwind_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unwind_clocks_r <= UNWIND_BOUND + i_job_watchdog + i_strobe_timeout);

  a_playback_to_traffic_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_valid_r && $fell(
      playing_r
  ) |-> $past(
      i_live_restored
  ));

  a_bank_answer_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_op_done |-> state_r inside {
      ST_CLAIM_WAIT, ST_BUILT_WAIT, ST_ABORT_WAIT, ST_RELEASE_WAIT, ST_TRIAL, ST_UNWIND} ||
      state_r == ST_RESTORE && stop_sent_r);
`endif

endmodule
