module ozk_cordic_mag
  import ozk_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  iq_t  i_sample,
    output mag_t o_mag
);

  localparam int WIDTH = SAMPLE_W + CORDIC_GUARD + 2;
  localparam int ROTATION_STAGES = (CORDIC_ITERATIONS + 2) / 2;
  localparam int GAIN_W = 16;
  localparam int GAIN_SHIFT = 19;
  localparam int X_W = WIDTH - 1;
  localparam int GAIN_PRODUCT_W = X_W + GAIN_W;
  localparam logic [GAIN_W-1:0] GAIN = GAIN_W'(CORDIC_GAIN_INV);

  if (ROTATION_STAGES + 1 != CORDIC_LATENCY) begin : g_latency_check
    $error("CORDIC stages do not match CORDIC_LATENCY");
  end

  typedef logic signed [WIDTH-1:0] coord_t;
  typedef struct packed {
    coord_t x;
    coord_t y;
  } vector_t;

  function automatic vector_t rotate(vector_t v, int shift);
    vector_t result;
    if (v.y >= 0) begin
      result.x = v.x + (v.y >>> shift);
      result.y = v.y - (v.x >>> shift);
    end else begin
      result.x = v.x - (v.y >>> shift);
      result.y = v.y + (v.x >>> shift);
    end
    return result;
  endfunction

  function automatic coord_t scaled_abs(sample_t value);
    logic signed [SAMPLE_W:0] wide;
    wide = (SAMPLE_W + 1)'(value);
    if (wide < 0) wide = -wide;
    return coord_t'(wide) <<< CORDIC_GUARD;
  endfunction

  // absolute value and iteration 0, then two iterations a stage
  vector_t stage_r[ROTATION_STAGES];
  vector_t start;

  assign start = '{x: scaled_abs(i_sample.i), y: scaled_abs(i_sample.q)};

  always_ff @(posedge i_clk) begin
    stage_r[0] <= rotate(start, 0);
  end

  for (genvar stage = 1; stage < ROTATION_STAGES; stage++) begin : g_stage
    localparam int FIRST = 2 * stage - 1;

    if (FIRST + 1 < CORDIC_ITERATIONS) begin : g_double
      always_ff @(posedge i_clk) begin
        stage_r[stage] <= rotate(rotate(stage_r[stage-1], FIRST), FIRST + 1);
      end
    end else begin : g_single
      always_ff @(posedge i_clk) begin
        stage_r[stage] <= rotate(stage_r[stage-1], FIRST);
      end
    end
  end

  // gain compensation
  // X and Y stay below 2^20 in magnitude, and mag stays near the true magnitude
  // of at most 46,341, so the clamp to 65535 is left out.
  logic [GAIN_PRODUCT_W-1:0] product;
  logic [GAIN_PRODUCT_W-GAIN_SHIFT-1:0] scaled;

  assign product = GAIN_PRODUCT_W'(stage_r[ROTATION_STAGES-1].x[X_W-1:0]) * GAIN_PRODUCT_W'(GAIN);
  assign scaled  = (GAIN_PRODUCT_W - GAIN_SHIFT)'(product >> GAIN_SHIFT);

  always_ff @(posedge i_clk) begin
    o_mag <= scaled[MAG_W-1:0];
  end

`ifndef SYNTHESIS
  // the rotation stages are not reset, so each check waits until its stage holds a sample taken after reset
  logic [ROTATION_STAGES-1:0] filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) filled_r <= '0;
    else filled_r <= {filled_r[ROTATION_STAGES-2:0], 1'b1};
  end

  // x only grows and must never reach the sign bit
  for (genvar stage = 0; stage < ROTATION_STAGES; stage++) begin : g_range
    a_x_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      filled_r[stage] |-> stage_r[stage].x >= 0);
  end

  a_mag_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    filled_r[ROTATION_STAGES-1] |-> scaled[GAIN_PRODUCT_W-GAIN_SHIFT-1:MAG_W] == '0);
`endif

endmodule
