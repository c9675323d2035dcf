module ozk_obs_refine
  import ozk_pkg::*;
#(
    parameter int PROBE_LANES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic [ALIGN_DELAY_W-1:0] i_delay,
    input logic [ALIGN_FRAC_W-1:0] i_frac,
    input mag_t i_amp_threshold,

    // conditioned read stream, borrowed while busy
    output logic o_cond_start,
    output logic [ALIGN_DELAY_W-1:0] o_cond_delay,
    output logic [ALIGN_FRAC_W-1:0] o_cond_frac,
    output logic o_cond_probe,
    output logic [PROBE_LANES-1:0][ALIGN_FRAC_W-1:0] o_probe_frac,
    output logic [PROBE_LANES-1:0] o_probe_back,
    // the refinement reads the observation and REF of the stream only
    /* verilator lint_off UNUSEDSIGNAL */
    input cond_stream_t i_cond,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [PROBE_LANES-1:0][1:0][1:0][ADAPT_W-1:0] i_probe_pair,
    input logic i_cond_busy,

    output logic o_busy,
    output logic o_done,
    output logic o_fail,
    output logic [ALIGN_DELAY_W-1:0] o_delay,
    output logic [ALIGN_FRAC_W-1:0] o_frac,
    output logic signed [ALIGN_GAIN_W-1:0] o_gain_i,
    output logic signed [ALIGN_GAIN_W-1:0] o_gain_q,
    output logic o_extremes_valid,
    output loop_gain_t o_jmin,
    output loop_gain_t o_jmax
);

  localparam int LANES = 2;
  localparam int PROBES = PROBE_LANES + 1;
  localparam int MAIN = PROBES - 1;
  localparam int VALUES = 2 * PROBES;
  localparam int POS_W = ALIGN_DELAY_W + ALIGN_FRAC_W;
  localparam int QUARTER = 1 << (ALIGN_FRAC_W - 2);
  localparam int OPERAND_W = 16;
  localparam int MULT_W = 2 * OPERAND_W;
  localparam int LANE_W = MULT_W + 1;
  localparam int SUM_W = 48;
  localparam int SHIFT_W = $clog2(SUM_W);
  localparam int SQUARE_W = MULT_W;
  localparam int POWER_DROP = 4;
  localparam int FIT_W = SQUARE_W - POWER_DROP;
  localparam int DIV_DEN_W = FIT_W + 1;
  localparam int DIV_SHIFT = ALIGN_FRAC_W - 3;
  localparam int DIV_NUM_W = FIT_W + DIV_SHIFT;
  localparam int DRAIN = 32;
  localparam int JUMP = 8;
  localparam int DRAIN_W = $clog2(DRAIN + 1);
  localparam int VALUE_W = $clog2(VALUES + 1);
  localparam int I = 1;
  localparam int Q = 0;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PROBE,
    ST_PROBE_RUN,
    ST_PROBE_DRAIN,
    ST_NORMALIZE,
    ST_SQUARE,
    ST_FIT,
    ST_DIVIDE,
    ST_GAIN,
    ST_GAIN_RUN,
    ST_GAIN_DRAIN,
    ST_SOLVE,
    ST_END
  } state_e;

  state_e state_r;
  logic [POS_W-1:0] coarse_r;
  logic [POS_W-1:0] fine_r;
  logic [DRAIN_W-1:0] drain_r;
  logic clear;
  logic gain_pass;
  logic solve_start;
  logic solve_done;
  logic solve_zero;
  logic divide_start;
  logic divide_done;
  logic divide_by_zero;
  logic [DIV_NUM_W-1:0] quotient;
  logic [SHIFT_W-1:0] shift_r;
  logic normalized;
  logic jump;
  logic probe_settled;
  logic [VALUE_W-1:0] square_r;
  logic signed [PROBES-1:0][SUM_W-1:0] corr_i;
  logic signed [PROBES-1:0][SUM_W-1:0] corr_q;
  logic signed [SUM_W-1:0] energy;
  logic signed [VALUES-1:0][SUM_W-1:0] work_r;
  logic [PROBES-1:0][SQUARE_W-1:0] power_r;
  logic signed [FIT_W:0] rise_r;
  logic signed [FIT_W+1:0] curvature_r;
  logic rise_negative_r;

  // The three probes sit a quarter sample apart around the first estimate and
  // run in one pass. The stream itself reads the latest one, and the probe
  // lanes of the stream read the other two, a sample further back where their
  // whole part is lower.
  logic [PROBES-1:0][POS_W-1:0] probe_position;
  logic [POS_W-1:0] read_position_r;
  logic [PROBE_LANES-1:0][POS_W-1:0] probe_position_r;
  logic position_ready_r;

  always_comb begin
    for (int probe = 0; probe < PROBES; probe++) begin
      probe_position[probe] = coarse_r + POS_W'(probe) * POS_W'(QUARTER) - POS_W'(QUARTER);
    end
  end

  // the read position is registered, and a pass starts one clock after it settles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_ready_r <= 1'b0;
    end else begin
      position_ready_r <= (state_r == ST_PROBE || state_r == ST_GAIN) && !o_cond_start;
    end
  end

  always_ff @(posedge i_clk) begin
    read_position_r <= state_r == ST_PROBE ? probe_position[MAIN] : fine_r;
    for (int lane = 0; lane < PROBE_LANES; lane++) begin
      probe_position_r[lane] <= probe_position[lane];
    end
  end

  assign o_cond_delay = read_position_r[POS_W-1-:ALIGN_DELAY_W];
  assign o_cond_frac  = read_position_r[ALIGN_FRAC_W-1:0];
  assign o_cond_probe = state_r == ST_PROBE;

  always_comb begin
    for (int lane = 0; lane < PROBE_LANES; lane++) begin
      o_probe_frac[lane] = probe_position_r[lane][ALIGN_FRAC_W-1:0];
      o_probe_back[lane] = probe_position_r[lane][POS_W-1-:ALIGN_DELAY_W] != o_cond_delay;
    end
  end

  assign o_cond_start = (state_r == ST_PROBE || state_r == ST_GAIN) && position_ready_r
      && !i_cond_busy;
  assign clear = o_cond_start;
  assign gain_pass = state_r inside {ST_GAIN, ST_GAIN_RUN, ST_GAIN_DRAIN};
  // Eight bits are taken at once while the top nine of every sum are sign
  // copies, which stops on the same shift as single steps do.
  always_comb begin
    normalized = shift_r == SHIFT_W'(SUM_W - 2);
    jump = shift_r <= SHIFT_W'(SUM_W - 2 - JUMP);
    for (int value = 0; value < VALUES; value++) begin
      normalized |= work_r[value][SUM_W-1] != work_r[value][SUM_W-2];
      jump &= work_r[value][SUM_W-1-:JUMP+1] == '0 || work_r[value][SUM_W-1-:JUMP+1] == '1;
    end
  end

  assign divide_start = state_r == ST_FIT && curvature_r > 0;
  assign solve_start  = state_r == ST_GAIN_DRAIN && drain_r == '0;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      o_done  <= 1'b0;
      o_fail  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      o_fail <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_PROBE;
          end
        end

        ST_PROBE: begin
          if (o_cond_start) begin
            state_r <= ST_PROBE_RUN;
          end
        end

        ST_PROBE_RUN: begin
          if (!i_cond_busy) begin
            state_r <= ST_PROBE_DRAIN;
          end
        end

        ST_PROBE_DRAIN: begin
          if (probe_settled) begin
            state_r <= ST_NORMALIZE;
          end
        end

        ST_NORMALIZE: begin
          if (normalized) begin
            state_r <= ST_SQUARE;
          end
        end

        ST_SQUARE: begin
          if (square_r == VALUE_W'(VALUES + 1)) begin
            state_r <= ST_FIT;
          end
        end

        ST_FIT: begin
          state_r <= curvature_r > 0 ? ST_DIVIDE : ST_GAIN;
        end

        ST_DIVIDE: begin
          if (divide_done) begin
            state_r <= ST_GAIN;
          end
        end

        ST_GAIN: begin
          if (o_cond_start) begin
            state_r <= ST_GAIN_RUN;
          end
        end

        ST_GAIN_RUN: begin
          if (!i_cond_busy) begin
            state_r <= ST_GAIN_DRAIN;
          end
        end

        ST_GAIN_DRAIN: begin
          if (drain_r == '0) begin
            state_r <= ST_SOLVE;
          end
        end

        ST_SOLVE: begin
          if (solve_done) begin
            state_r <= ST_END;
            o_done  <= !solve_zero;
            o_fail  <= solve_zero;
          end
        end

        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  assign o_busy = state_r != ST_IDLE;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      coarse_r <= {i_delay, i_frac};
      fine_r   <= {i_delay, i_frac};
    end else if (state_r == ST_DIVIDE && divide_done && !divide_by_zero) begin
      if (quotient > DIV_NUM_W'(QUARTER)) begin
        fine_r <= rise_negative_r ? coarse_r - POS_W'(QUARTER) : coarse_r + POS_W'(QUARTER);
      end else begin
        fine_r <= rise_negative_r ? coarse_r - POS_W'(quotient) : coarse_r + POS_W'(quotient);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
    end else if (state_r == ST_GAIN_RUN) begin
      drain_r <= DRAIN_W'(DRAIN);
    end else if (drain_r != '0) begin
      drain_r <= drain_r - DRAIN_W'(1);
    end
  end

  // y conj(yd) of every probe and |yd|^2 of every used sample, on 16-bit operands
  logic [1:0] use_r;
  logic [1:0] use_2_r;
  logic valid_3_r;
  logic [1:0] carry_r;
  logic signed [PROBES-1:0][1:0][1:0][ADAPT_W-1:0] probe_pair;
  logic signed [OPERAND_W-1:0] y_i[PROBES][LANES];
  logic signed [OPERAND_W-1:0] y_q[PROBES][LANES];
  logic signed [OPERAND_W-1:0] r_i[LANES];
  logic signed [OPERAND_W-1:0] r_q[LANES];
  logic signed [MULT_W-1:0] product_r[PROBES][LANES][4];
  logic signed [MULT_W-1:0] energy_product_r[LANES][2];
  logic [LANES-1:0][LANE_W-1:0] lane_i_r[PROBES];
  logic [LANES-1:0][LANE_W-1:0] lane_q_r[PROBES];
  logic [LANES-1:0][LANE_W-1:0] lane_energy_r;

  always_comb begin
    probe_pair[MAIN] = i_cond.obs_pair;
    for (int lane = 0; lane < PROBE_LANES; lane++) begin
      probe_pair[lane] = i_probe_pair[lane];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int probe = 0; probe < PROBES; probe++) begin
        y_i[probe][lane] = OPERAND_W'($signed(probe_pair[probe][lane][I]) >>> 2);
        y_q[probe][lane] = OPERAND_W'($signed(probe_pair[probe][lane][Q]) >>> 2);
      end
      r_i[lane] = OPERAND_W'(i_cond.ref_pair[lane].i >>> 1);
      r_q[lane] = OPERAND_W'(i_cond.ref_pair[lane].q >>> 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_r <= '0;
      use_2_r <= '0;
      valid_3_r <= 1'b0;
      carry_r <= '0;
    end else begin
      use_r <= i_cond.valid ? i_cond.use_sample : '0;
      use_2_r <= use_r;
      valid_3_r <= use_2_r != '0;
      carry_r <= {carry_r[0], valid_3_r};
    end
  end

  // a probe sum is read once the stream has ended and its last term has carried
  assign probe_settled = !i_cond_busy && !i_cond.valid && use_r == '0 && use_2_r == '0
      && !valid_3_r && carry_r == '0;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int probe = 0; probe < PROBES; probe++) begin
        product_r[probe][lane][0] <= y_i[probe][lane] * r_i[lane];
        product_r[probe][lane][1] <= y_q[probe][lane] * r_q[lane];
        product_r[probe][lane][2] <= y_q[probe][lane] * r_i[lane];
        product_r[probe][lane][3] <= y_i[probe][lane] * r_q[lane];
      end
      energy_product_r[lane][0] <= r_i[lane] * r_i[lane];
      energy_product_r[lane][1] <= r_q[lane] * r_q[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int probe = 0; probe < PROBES; probe++) begin
        if (use_r[lane]) begin
          lane_i_r[probe][lane] <= LANE_W'(product_r[probe][lane][0])
              + LANE_W'(product_r[probe][lane][1]);
          lane_q_r[probe][lane] <= LANE_W'(product_r[probe][lane][2])
              - LANE_W'(product_r[probe][lane][3]);
        end else begin
          lane_i_r[probe][lane] <= '0;
          lane_q_r[probe][lane] <= '0;
        end
      end
      if (use_r[lane]) begin
        lane_energy_r[lane] <= LANE_W'(energy_product_r[lane][0]) + LANE_W'(energy_product_r[lane][1]);
      end else begin
        lane_energy_r[lane] <= '0;
      end
    end
  end

  for (genvar probe = 0; probe < PROBES; probe++) begin : g_probe
    ozk_obs_accumulator #(
        .TERM_W(LANE_W),
        .SUM_W (SUM_W)
    ) u_corr_i (
        .i_clk  (i_clk),
        .i_clear(clear),
        .i_term (lane_i_r[probe]),
        .o_sum  (corr_i[probe])
    );

    ozk_obs_accumulator #(
        .TERM_W(LANE_W),
        .SUM_W (SUM_W)
    ) u_corr_q (
        .i_clk  (i_clk),
        .i_clear(clear),
        .i_term (lane_q_r[probe]),
        .o_sum  (corr_q[probe])
    );
  end

  ozk_obs_accumulator #(
      .TERM_W(LANE_W),
      .SUM_W (SUM_W)
  ) u_energy (
      .i_clk  (i_clk),
      .i_clear(clear),
      .i_term (lane_energy_r),
      .o_sum  (energy)
  );

  // probe sums, then one shift a clock until a sum fills its top bits
  always_ff @(posedge i_clk) begin
    if (state_r == ST_PROBE_DRAIN && probe_settled) begin
      for (int probe = 0; probe < PROBES; probe++) begin
        work_r[2*probe+I] <= corr_i[probe];
        work_r[2*probe+Q] <= corr_q[probe];
      end
      shift_r <= '0;
    end else if (state_r == ST_NORMALIZE && !normalized) begin
      for (int value = 0; value < VALUES; value++) begin
        work_r[value] <= jump ? work_r[value] <<< JUMP : work_r[value] <<< 1;
      end
      shift_r <= shift_r + (jump ? SHIFT_W'(JUMP) : SHIFT_W'(1));
    end
  end

  // |c|^2 of each probe from 16-bit mantissas, one square a clock
  logic signed [OPERAND_W-1:0] mantissa;
  logic [SQUARE_W-1:0] square_value_r;
  logic [1:0] square_probe_r;
  logic square_valid_r;

  always_comb begin
    mantissa = '0;
    for (int value = 0; value < VALUES; value++) begin
      if (square_r == VALUE_W'(value)) begin
        mantissa = work_r[value][SUM_W-1-:OPERAND_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != ST_SQUARE) begin
      square_r <= '0;
      square_valid_r <= 1'b0;
    end else begin
      square_r <= square_r + VALUE_W'(1);
      square_valid_r <= square_r < VALUE_W'(VALUES);
      square_probe_r <= 2'(square_r >> 1);
      square_value_r <= SQUARE_W'($signed(mantissa) * $signed(mantissa));
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_NORMALIZE) begin
      power_r <= '0;
    end else if (square_valid_r) begin
      power_r[square_probe_r] <= power_r[square_probe_r] + square_value_r;
    end
  end

  // parabola through the probes, offset = (p+ - p-) / (8 (2 p0 - p- - p+)) samples
  logic [PROBES-1:0][FIT_W-1:0] fit_power;
  logic [FIT_W:0] rise_magnitude;

  always_comb begin
    for (int probe = 0; probe < PROBES; probe++) begin
      fit_power[probe] = power_r[probe][SQUARE_W-1:POWER_DROP];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SQUARE) begin
      rise_r <= $signed({1'b0, fit_power[2]}) - $signed({1'b0, fit_power[0]});
      curvature_r <= $signed(
          {1'b0, fit_power[1], 1'b0}
      ) - $signed(
          {2'b0, fit_power[0]}
      ) - $signed(
          {2'b0, fit_power[2]}
      );
    end
    if (divide_start) begin
      rise_negative_r <= rise_r < 0;
    end
  end

  assign rise_magnitude = $unsigned(rise_r < 0 ? -rise_r : rise_r);

  // The fit rounds down, so the remainder is not used, and the divider is
  // started only from the fit state.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIV_DEN_W-1:0] remainder;
  logic divide_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  ozk_seq_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (divide_start),
      .i_dividend   (DIV_NUM_W'(rise_magnitude) << DIV_SHIFT),
      .i_divisor    (DIV_DEN_W'(curvature_r)),
      .o_busy       (divide_busy),
      .o_done       (divide_done),
      .o_quotient   (quotient),
      .o_remainder  (remainder),
      .o_div_by_zero(divide_by_zero)
  );

  assign o_delay = fine_r[POS_W-1-:ALIGN_DELAY_W];
  assign o_frac  = fine_r[ALIGN_FRAC_W-1:0];

  // gain, inverse and loop gain extremes on the aligned read
  ozk_obs_gain_est u_gain_est (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (state_r == ST_GAIN && o_cond_start),
      .i_enable        (gain_pass),
      .i_valid         (i_cond.valid),
      .i_use_sample    (i_cond.use_sample),
      .i_obs_pair      (i_cond.obs_pair),
      .i_ref_pair      (i_cond.ref_pair),
      .i_threshold     (i_amp_threshold),
      .i_solve         (solve_start),
      .i_corr_i        (corr_i[MAIN]),
      .i_corr_q        (corr_q[MAIN]),
      .i_energy        (energy),
      .o_done          (solve_done),
      .o_zero          (solve_zero),
      .o_gain_i        (o_gain_i),
      .o_gain_q        (o_gain_q),
      .o_extremes_valid(o_extremes_valid),
      .o_jmin          (o_jmin),
      .o_jmax          (o_jmax)
  );

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_curvature_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      divide_start |-> (FIT_W + 3)'(curvature_r) < (FIT_W + 3)'(1 << DIV_DEN_W));
`endif

endmodule
