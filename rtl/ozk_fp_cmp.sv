module ozk_fp_cmp
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  fp32_t i_a,
    input  fp32_t i_b,
    output logic  o_valid,
    output logic  o_less,
    output logic  o_equal,
    output logic  o_greater
);

  logic a_zero;
  logic b_zero;
  logic [30:0] a_magnitude;
  logic [30:0] b_magnitude;
  logic a_sign;
  logic b_sign;
  logic magnitude_less;
  logic magnitude_equal;
  logic equal;
  logic less;

  // zeros of either sign and flushed subnormals compare equal
  assign a_zero = fp_is_zero(i_a);
  assign b_zero = fp_is_zero(i_b);
  assign a_magnitude = a_zero ? '0 : i_a[30:0];
  assign b_magnitude = b_zero ? '0 : i_b[30:0];
  assign a_sign = i_a[31] & !a_zero;
  assign b_sign = i_b[31] & !b_zero;
  assign magnitude_less = a_magnitude < b_magnitude;
  assign magnitude_equal = a_magnitude == b_magnitude;

  assign equal = magnitude_equal && a_sign == b_sign;
  always_comb begin
    if (a_sign != b_sign) begin
      less = a_sign;
    end else if (a_sign) begin
      less = !magnitude_less && !magnitude_equal;
    end else begin
      less = magnitude_less;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_less <= less;
    o_equal <= equal;
    o_greater <= !less && !equal;
  end

`ifndef SYNTHESIS
  one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(
      {o_less, o_equal, o_greater}
  ));
`endif

endmodule
