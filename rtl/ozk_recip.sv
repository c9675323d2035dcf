module ozk_recip #(
    parameter  int SIDE_W  = 1,
    localparam int MANT_W  = 16,
    localparam int RECIP_W = 17
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [MANT_W-1:0] i_mant,
    input logic [SIDE_W-1:0] i_side,

    output logic [RECIP_W-1:0] o_recip,
    output logic [ SIDE_W-1:0] o_side
);

  localparam int INDEX_W = 8;
  localparam int SEED_W = 16;
  localparam int PRODUCT_W = MANT_W + SEED_W;
  localparam int CORRECTION_W = 17;
  localparam int LATENCY = 4;

  // seed
  logic [SEED_W-1:0] seed;
  logic [SEED_W-1:0] seed_r;
  logic [MANT_W-1:0] mant_r;

  ozk_recip_table u_table (
      .i_index(i_mant[MANT_W-2-:INDEX_W]),
      .o_value(seed)
  );

  always_ff @(posedge i_clk) begin
    seed_r <= seed;
    mant_r <= i_mant;
  end

  // newton step x1 = x0 * (2 - m * x0)
  logic [PRODUCT_W-1:0] product_r;
  logic [SEED_W-1:0] seed_d_r;

  always_ff @(posedge i_clk) begin
    product_r <= mant_r * seed_r;
    seed_d_r  <= seed_r;
  end

  // m * x0 is near 1.0 (2^31), so 2^32 - product keeps 32 bits
  // verilator lint_off UNUSEDSIGNAL
  // the low bits of both products are dropped by design
  logic [PRODUCT_W-1:0] correction_full;
  logic [CORRECTION_W-1:0] correction_r;
  logic [SEED_W-1:0] seed_dd_r;

  assign correction_full = -product_r;

  always_ff @(posedge i_clk) begin
    correction_r <= correction_full[PRODUCT_W-1-:CORRECTION_W];
    seed_dd_r <= seed_d_r;
  end

  logic [SEED_W+CORRECTION_W-1:0] refined;
  // verilator lint_on UNUSEDSIGNAL

  assign refined = seed_dd_r * correction_r;

  always_ff @(posedge i_clk) begin
    o_recip <= refined[SEED_W+CORRECTION_W-1-:RECIP_W];
  end

  // sideband
  logic [SIDE_W-1:0] side_r[LATENCY];

  always_ff @(posedge i_clk) begin
    side_r[0] <= i_side;
    for (int stage = 1; stage < LATENCY; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
  end

  assign o_side = side_r[LATENCY-1];

`ifndef SYNTHESIS
  // the pipeline is not reset, so the check follows only mantissas that entered after reset
  logic [LATENCY-1:0] mant_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mant_ok_r <= '0;
    else mant_ok_r <= {mant_ok_r[LATENCY-2:0], i_mant[MANT_W-1]};
  end

  property p_recip_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    mant_ok_r[LATENCY-1] |-> o_recip >= RECIP_W'(1 << (RECIP_W - 2)) && o_recip <= RECIP_W'(1 << (RECIP_W - 1));
  endproperty
  a_recip_in_range :
  assert property (p_recip_in_range);
`endif

endmodule
