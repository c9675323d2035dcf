module ozk_solver_check
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
  import ozk_solver_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_accept,
    input col_shift_t [COEFFS-1:0] i_col_shift,

    input  logic   [COEFF_W-1:0] i_slot_index,
    input  cfp32_t               i_read_data,
    output cfp32_t               o_balanced,

    input logic                      i_result_valid,
    input logic        [COEFF_W-1:0] i_result_index,
    input solver_tag_e               i_result_tag,
    input cfp32_t                    i_result,

    output cfp32_t o_unscaled,
    output fp32_t  o_cond_estimate,
    output fp32_t  o_theta_norm
);

  // column exponents of the job
  col_shift_t [COEFFS-1:0] shift_r;

  always_ff @(posedge i_clk) begin
    if (i_accept) shift_r <= i_col_shift;
  end

  // x_j times 2^s_j, an exponent adjust
  assign o_unscaled = '{
          re: fp_ldexp(i_result.re, (FP_EXP_W + 1)'(shift_r[i_result_index])),
          im: fp_ldexp(i_result.im, (FP_EXP_W + 1)'(shift_r[i_result_index]))
      };

  // theta_j times 2^-s_j, exponent taken with the slot a clock ahead of its data
  logic signed [FP_EXP_W:0] balance_shift_r;

  always_ff @(posedge i_clk) begin
    balance_shift_r <= -(FP_EXP_W + 1)'(shift_r[i_slot_index]);
  end

  assign o_balanced = '{
          re: fp_ldexp(i_read_data.re, balance_shift_r),
          im: fp_ldexp(i_read_data.im, balance_shift_r)
      };

  // condition estimate and coefficient norm, cleared at start
  fp32_t cond_r;
  fp32_t norm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_accept) begin
      cond_r <= FP_ZERO;
      norm_r <= FP_ZERO;
    end else if (i_result_valid && i_result_tag == TAG_COND) begin
      cond_r <= i_result.re;
    end else if (i_result_valid && i_result_tag == TAG_NORM) begin
      norm_r <= i_result.re;
    end
  end

  assign o_cond_estimate = cond_r;
  assign o_theta_norm = norm_r;

`ifndef SYNTHESIS
  a_estimate_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && i_result_tag == TAG_COND |-> !i_result.re[31]);
`endif

endmodule
