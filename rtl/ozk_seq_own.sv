module ozk_seq_own
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,

    // job of the sequence, and its start
    input logic i_idle,
    input logic i_latch,
    input job_e i_job_next,
    input logic [CHAIN_W-1:0] i_chain_next,
    input job_e i_job,
    input logic [CHAIN_W-1:0] i_chain,
    input logic i_in_ilc,
    input logic i_end_use_ref,

    // registers
    input ilc_cfg_t i_ilc_cfg,
    input cap_cfg_t i_cap_cfg,
    input solver_cfg_t i_solver_cfg,
    input align_t [CHAINS-1:0] i_align,
    input fp32_t i_nmse_alarm,
    input logic i_align_fixed,

    // parameters in force, the registers outside a job
    output ilc_cfg_t o_ilc_cfg,
    output cap_cfg_t o_cap_cfg,
    output solver_cfg_t o_solver_cfg,
    output align_t o_align,
    output logic [3:0] o_job_iterations,
    output logic [2:0] o_job_log2_l,
    output logic [3:0] o_job_log2_n,
    output logic [31:0] o_job_watchdog,
    output logic o_job_known,
    output fp32_t o_job_alarm,
    output logic o_estimate,

    // measured alignment and automatic step
    input align_update_t i_align_update,
    input logic [STEP_W-1:0] i_auto_step,
    input logic i_auto_step_valid,
    output align_update_t o_align_update,

    // REF owner tag
    input  logic i_ref_capture_start,
    input  logic i_live_capture_start,
    input  logic i_ref_done,
    input  logic i_ref_written,
    output logic o_ref_ok,
    output logic o_ref_pending,
    output logic o_ref_locked
);

  ilc_cfg_t ilc_cfg_r;
  cap_cfg_t cap_cfg_r;
  solver_cfg_t solver_cfg_r;
  align_t align_r;
  fp32_t alarm_r;
  logic estimate_r;
  logic align_taken;
  logic step_taken;
  logic step_pending_r;
  align_t chain_align;

  always_comb begin
    chain_align = i_align[0];
    for (int c = 0; c < CHAINS; c++) begin
      if (i_chain_next == CHAIN_W'(c)) chain_align = i_align[c];
    end
  end

  // parameters latched at the job start
  always_ff @(posedge i_clk) begin
    if (i_latch) begin
      ilc_cfg_r <= i_ilc_cfg;
      cap_cfg_r <= i_cap_cfg;
      solver_cfg_r <= i_solver_cfg;
      align_r <= chain_align;
      alarm_r <= i_nmse_alarm;
    end

    // The first capture of an estimating job runs with the alignment unknown,
    // so its slip check compares with the committed sum.
    if (i_latch) begin
      if (i_job_next == JOB_IDENTIFY && !i_align_fixed) align_r.known <= 1'b0;
    end else begin
      if (align_taken) align_r <= i_align_update.value;
      if (step_taken) align_r.step <= i_auto_step;
    end
  end

  // measured alignment and automatic step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      estimate_r <= 1'b0;
    end else if (i_latch) begin
      estimate_r <= i_job_next == JOB_IDENTIFY && !i_align_fixed;
    end
  end

  assign align_taken = estimate_r && i_align_update.valid && !i_idle &&
      i_align_update.chain == i_chain;
  assign step_taken = estimate_r && i_in_ilc && ilc_cfg_r.auto_step && i_auto_step_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_align_update <= '0;
      step_pending_r <= 1'b0;
    end else begin
      o_align_update <= '0;
      if (align_taken) begin
        o_align_update <= i_align_update;
      end else if (step_pending_r) begin
        o_align_update.valid <= 1'b1;
        o_align_update.chain <= i_chain;
        o_align_update.value <= align_r;
      end
      if (i_idle) begin
        step_pending_r <= 1'b0;
      end else if (step_taken) begin
        step_pending_r <= 1'b1;
      end else if (!align_taken) begin
        step_pending_r <= 1'b0;
      end
    end
  end

  // REF owner tag
  logic ref_valid_r;
  logic ref_any_r;
  logic ref_pending_r;
  logic [CHAIN_W-1:0] ref_chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_valid_r <= 1'b0;
      ref_any_r <= 1'b0;
      ref_pending_r <= 1'b0;
      ref_chain_r <= '0;
    end else begin
      if (i_ref_capture_start || i_live_capture_start) begin
        ref_valid_r   <= 1'b0;
        ref_pending_r <= 1'b0;
      end else if (i_ref_done) begin
        ref_valid_r <= 1'b1;
        ref_any_r <= 1'b0;
        ref_chain_r <= i_chain;
        ref_pending_r <= i_job == JOB_REF_CAPTURE;
      end else if (i_ref_written) begin
        ref_valid_r <= 1'b1;
        ref_any_r <= 1'b1;
        ref_pending_r <= 1'b1;
      end else if (i_end_use_ref) begin
        ref_pending_r <= 1'b0;
      end
    end
  end

  assign o_ref_ok = ref_valid_r && (ref_any_r || ref_chain_r == i_chain);
  assign o_ref_pending = ref_pending_r;
  assign o_ref_locked = !i_idle || (ref_pending_r && !ref_any_r);

  // Outside a job the units see the registers themselves, so the steering
  // never works from parameters that were latched before or never latched.
  assign o_ilc_cfg = i_idle ? i_ilc_cfg : ilc_cfg_r;
  assign o_cap_cfg = i_idle ? i_cap_cfg : cap_cfg_r;
  assign o_solver_cfg = i_idle ? i_solver_cfg : solver_cfg_r;
  assign o_align = i_idle ? chain_align : align_r;
  assign o_job_iterations = ilc_cfg_r.iterations;
  assign o_job_log2_l = ilc_cfg_r.log2_l;
  assign o_job_log2_n = ilc_cfg_r.log2_n;
  assign o_job_watchdog = cap_cfg_r.watchdog;
  assign o_job_known = align_r.known;
  assign o_job_alarm = alarm_r;
  assign o_estimate = estimate_r;

`ifndef SYNTHESIS
  a_align_update_in_estimate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_align_update.valid |-> align_taken);
`endif

endmodule
