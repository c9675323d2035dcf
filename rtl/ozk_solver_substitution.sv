module ozk_solver_substitution
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
  import ozk_solver_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_idle,
    input logic i_at_step,

    input logic                      i_result_valid,
    input logic        [COEFF_W-1:0] i_result_index,
    input solver_tag_e               i_result_tag,
    input cfp32_t                    i_result,

    output logic                 o_pending_valid,
    output cfp32_t               o_pending_value,
    output logic   [COEFF_W-1:0] o_pending_index,
    output logic                 o_next_valid,
    output cfp32_t               o_step_value
);

  logic v_result;
  logic scaled_result;
  logic step_taken;
  logic next_valid_r;

  assign v_result = i_result_valid && i_result_tag inside {TAG_FORWARD_V, TAG_BACK_V};
  assign scaled_result = i_result_valid && i_result_tag inside {TAG_FORWARD_Y, TAG_BACK_X};
  assign step_taken = i_at_step && next_valid_r;

  // v_k waiting for its scale by r_k, issued ahead of any update term
  logic pending_valid_r;
  cfp32_t pending_value_r;
  logic [COEFF_W-1:0] pending_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= 1'b0;
    end else if (i_idle || pending_valid_r) begin
      pending_valid_r <= 1'b0;
    end else if (v_result) begin
      pending_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v_result) begin
      pending_value_r <= i_result;
      pending_index_r <= i_result_index;
    end
  end

  // y_k or x_k, held for the updates of its step
  cfp32_t next_value_r;
  cfp32_t step_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
    end else if (i_idle || step_taken) begin
      next_valid_r <= 1'b0;
    end else if (scaled_result) begin
      next_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scaled_result) next_value_r <= i_result;
    if (step_taken) step_value_r <= next_value_r;
  end

  assign o_pending_valid = pending_valid_r;
  assign o_pending_value = pending_value_r;
  assign o_pending_index = pending_index_r;
  assign o_next_valid = next_valid_r;
  assign o_step_value = step_value_r;

`ifndef SYNTHESIS
  a_no_scale_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v_result |-> !pending_valid_r);
`endif

endmodule
