module ozk_solver_factor
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
  import ozk_solver_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_idle,
    input logic [COEFF_W-1:0] i_step,
    input logic               i_diagonal,

    input logic                      i_result_valid,
    input logic        [COEFF_W-1:0] i_result_index,
    input solver_tag_e               i_result_tag,
    input fp32_t                     i_result_re,

    input  logic  i_rsqrt_valid,
    input  fp32_t i_rsqrt_data,
    output logic  o_rsqrt_start,
    output logic  o_rsqrt_done,
    output logic  o_pivot_fail,

    output fp32_t               o_delta,
    output fp32_t               o_pivot,
    output fp32_t               o_pivot_max,
    output logic  [COEFF_W-1:0] o_pivot_min_index,
    output fp32_t               o_rsqrt_result,
    output fp32_t [ COEFFS-1:0] o_recip
);

  localparam logic signed [FP_EXP_W:0] LOADING_SHIFT = -(FP_EXP_W + 1)'($clog2(COEFFS));

  // positive FP32 values order like their bit patterns
  function automatic logic positive_greater(logic [30:0] a, logic [30:0] b);
    return a > b;
  endfunction

  // pivot of the current row
  logic pivot_result;
  logic pivot_bad;

  assign pivot_result = i_result_valid && i_result_tag == TAG_ROW && i_result_index == i_step;
  assign pivot_bad = i_result_re[31] || fp_is_zero(i_result_re);
  assign o_pivot_fail = pivot_result && pivot_bad;
  assign o_rsqrt_start = pivot_result && !pivot_bad;

  // reciprocal square root handshake
  logic rsqrt_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsqrt_ready_r <= 1'b0;
    end else if (i_idle || o_rsqrt_start) begin
      rsqrt_ready_r <= 1'b0;
    end else if (i_rsqrt_valid) begin
      rsqrt_ready_r <= 1'b1;
    end
  end

  assign o_rsqrt_done = rsqrt_ready_r;

  // loading, pivot extremes and reciprocals
  fp32_t delta_r;
  fp32_t pivot_r;
  fp32_t pivot_max_r;
  logic [30:0] pivot_min_r;
  logic [COEFF_W-1:0] pivot_min_index_r;
  fp32_t rsqrt_result_r;
  fp32_t [COEFFS-1:0] recip_r;

  always_ff @(posedge i_clk) begin
    if (i_result_valid && i_result_tag == TAG_LOADING) begin
      delta_r <= fp_ldexp(i_result_re, LOADING_SHIFT);
    end

    if (o_rsqrt_start) begin
      pivot_r <= i_result_re;
      if (i_step == '0 || positive_greater(i_result_re[30:0], pivot_max_r[30:0])) begin
        pivot_max_r <= i_result_re;
      end
      if (i_step == '0 || positive_greater(pivot_min_r, i_result_re[30:0])) begin
        pivot_min_r <= i_result_re[30:0];
        pivot_min_index_r <= i_step;
      end
    end

    if (i_rsqrt_valid) begin
      rsqrt_result_r <= i_rsqrt_data;
    end

    if (i_diagonal) begin
      recip_r[i_step] <= rsqrt_result_r;
    end
  end

  assign o_delta = delta_r;
  assign o_pivot = pivot_r;
  assign o_pivot_max = pivot_max_r;
  assign o_pivot_min_index = pivot_min_index_r;
  assign o_rsqrt_result = rsqrt_result_r;
  assign o_recip = recip_r;

`ifndef SYNTHESIS
  a_diagonal_after_rsqrt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_diagonal |-> rsqrt_ready_r);
`endif

endmodule
