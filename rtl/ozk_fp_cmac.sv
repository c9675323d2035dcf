module ozk_fp_cmac
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
#(
    parameter int INDEX_W = 5,
    parameter int TAG_W   = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic                 i_first,
    input  logic                 i_last,
    input  logic   [INDEX_W-1:0] i_index,
    input  logic   [  TAG_W-1:0] i_tag,
    input  cfp32_t               i_a,
    input  cfp32_t               i_b,
    input  cfp32_t               i_c,
    input  logic                 i_conj_a,
    input  logic                 i_conj_b,
    input  logic                 i_negate,
    output logic                 o_valid,
    output logic   [INDEX_W-1:0] o_index,
    output logic   [  TAG_W-1:0] o_tag,
    output cfp32_t               o_result,
    output logic                 o_active
);

  localparam int ENTRIES = 2 ** INDEX_W;
  localparam int SUM_STAGE = FP_MUL_LATENCY + FP_ADD_LATENCY;
  localparam int READ_STAGE = SUM_STAGE - 1;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic negate;
    logic [INDEX_W-1:0] index;
    logic [TAG_W-1:0] tag;
    cfp32_t c;
  } control_t;

  control_t [FP_CMAC_LATENCY-1:0] control_r;
  control_t control_in;

  // Each stage tap reads only the fields used at that stage.
  /* verilator lint_off UNUSEDSIGNAL */
  control_t at_sum;
  control_t at_read;
  control_t at_acc;
  control_t at_out;
  /* verilator lint_on UNUSEDSIGNAL */
  cfp32_t a;
  cfp32_t b;

  // conjugates are sign flips on the way in
  assign a = '{re: i_a.re, im: i_conj_a ? fp_negate(i_a.im) : i_a.im};
  assign b = '{re: i_b.re, im: i_conj_b ? fp_negate(i_b.im) : i_b.im};

  assign control_in = '{
          valid: i_valid,
          first: i_first,
          last: i_last,
          negate: i_negate,
          index: i_index,
          tag: i_tag,
          c: i_c
      };

  // control pipeline, only the valid bits are reset
  logic [FP_CMAC_LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    control_r <= {control_r[FP_CMAC_LATENCY-2:0], control_in};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FP_CMAC_LATENCY-2:0], i_valid};
    end
  end

  // partial products
  fp32_t [3:0] product;
  logic  [3:0] product_valid;
  logic  [1:0] sum_valid;
  logic  [1:0] acc_valid;

  ozk_fp_mul u_mul_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_a      (a.re),
      .i_b      (b.re),
      .o_valid  (product_valid[0]),
      .o_product(product[0])
  );

  ozk_fp_mul u_mul_ii (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_a      (a.im),
      .i_b      (fp_negate(b.im)),
      .o_valid  (product_valid[1]),
      .o_product(product[1])
  );

  ozk_fp_mul u_mul_ri (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_a      (a.re),
      .i_b      (b.im),
      .o_valid  (product_valid[2]),
      .o_product(product[2])
  );

  ozk_fp_mul u_mul_ir (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_a      (a.im),
      .i_b      (b.re),
      .o_valid  (product_valid[3]),
      .o_product(product[3])
  );

  // product sums
  cfp32_t sum;

  always_comb begin
    at_sum = control_r[FP_MUL_LATENCY-1];
    at_sum.valid = valid_r[FP_MUL_LATENCY-1];
  end

  ozk_fp_add u_add_re (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(at_sum.valid),
      .i_a    (product[0]),
      .i_b    (product[1]),
      .o_valid(sum_valid[0]),
      .o_sum  (sum.re)
  );

  ozk_fp_add u_add_im (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(at_sum.valid),
      .i_a    (product[2]),
      .i_b    (product[3]),
      .o_valid(sum_valid[1]),
      .o_sum  (sum.im)
  );

  // accumulator file
  // The file is read one clock before the accumulate adder and written from
  // its output, so two terms on one index must be FP_CMAC_ACC_GAP clocks apart.
  cfp32_t [ENTRIES-1:0] accumulator;
  cfp32_t accumulator_r;
  cfp32_t addend;
  cfp32_t base;

  always_comb begin
    at_read = control_r[READ_STAGE-1];
    at_read.valid = valid_r[READ_STAGE-1];
    at_acc = control_r[SUM_STAGE-1];
    at_acc.valid = valid_r[SUM_STAGE-1];
    at_out = control_r[FP_CMAC_LATENCY-1];
    at_out.valid = valid_r[FP_CMAC_LATENCY-1];
  end

  always_ff @(posedge i_clk) begin
    accumulator_r <= accumulator[at_read.index];
    if (at_out.valid) begin
      accumulator[at_out.index] <= o_result;
    end
  end

  assign addend = at_acc.negate ? '{re: fp_negate(sum.re), im: fp_negate(sum.im)} : sum;
  assign base   = at_acc.first ? at_acc.c : accumulator_r;

  ozk_fp_add u_acc_re (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(at_acc.valid),
      .i_a    (base.re),
      .i_b    (addend.re),
      .o_valid(acc_valid[0]),
      .o_sum  (o_result.re)
  );

  ozk_fp_add u_acc_im (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(at_acc.valid),
      .i_a    (base.im),
      .i_b    (addend.im),
      .o_valid(acc_valid[1]),
      .o_sum  (o_result.im)
  );

  // outputs
  assign o_valid = at_out.valid & at_out.last;
  assign o_index = at_out.index;
  assign o_tag = at_out.tag;
  assign o_active = |valid_r;

`ifndef SYNTHESIS
  // a term must not read an accumulator that a term still in flight will write
  logic [FP_CMAC_ACC_GAP-2:0][INDEX_W-1:0] pending_index;
  logic [FP_CMAC_ACC_GAP-2:0] pending_valid;

  always_comb begin
    for (int stage = 0; stage < FP_CMAC_ACC_GAP - 1; stage++) begin
      pending_index[stage] = control_r[stage].index;
      pending_valid[stage] = valid_r[stage];
    end
  end

  for (genvar stage = 0; stage < FP_CMAC_ACC_GAP - 1; stage++) begin : g_gap_check
    accumulate_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_first && pending_valid[stage] |-> pending_index[stage] != i_index);
  end

  units_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    product_valid == {4{at_sum.valid}} && sum_valid == {2{at_acc.valid}} &&
    acc_valid == {2{at_out.valid}});
  result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_result));
`endif

endmodule
