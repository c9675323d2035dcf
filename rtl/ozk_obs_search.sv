module ozk_obs_search
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input search_window_t i_window,
    input logic [3:0] i_log2_n,
    input logic i_obs_bank,

    output cap_req_t o_ref_req,
    input  cap_rsp_t i_ref_rsp,
    output cap_req_t o_obs_req,
    input  cap_rsp_t i_obs_rsp,

    output logic o_busy,
    output logic o_done,
    output logic o_fail,
    output logic [ALIGN_DELAY_W-1:0] o_delay,
    output logic [ALIGN_FRAC_W-1:0] o_frac,
    output logic o_pattern_valid,
    output logic [SLIP_LAGS-1:0][SLIP_PATTERN_W-1:0] o_pattern
);

  localparam int WORD_LSB = $clog2(CAP_WORD_SAMPLES);
  localparam int PASS_LAGS = 16;
  localparam int PASS_LAG_W = $clog2(PASS_LAGS);
  localparam int LAG_W = CAP_INDEX_W;
  localparam int OFFSET_W = SEARCH_LAGS_W + 1;
  localparam int PASS_W = OFFSET_W - PASS_LAG_W;
  localparam int CORR_W = 48;
  localparam int CORR_MAG_W = CORR_W - 1;
  localparam int POS_W = $clog2(CORR_W);
  localparam int MANT_W = 16;
  localparam int SQUARE_W = 2 * MANT_W;
  localparam int LAG_POWER_W = SQUARE_W + 1;
  localparam int EXP_W = 8;
  localparam int SCAN_STAGES = 7;
  localparam int HISTORY = 5;
  localparam int CENTER = 2;
  localparam int DIFF_W = MANT_W + 1;
  localparam int DIV_NUM_W = 32;
  localparam int DIV_DEN_W = MANT_W + 3;

  typedef logic [POS_W-1:0] pos_t;

  // |c|^2 as a normalized mantissa and an exponent, zero when the mantissa is zero
  typedef struct packed {
    logic [EXP_W-1:0]  exponent;
    logic [MANT_W-1:0] mantissa;
  } power_t;

  function automatic pos_t msb_index(input logic [CORR_MAG_W-1:0] value);
    pos_t index;
    index = '0;
    for (int bit_index = 0; bit_index < CORR_MAG_W; bit_index++) begin
      if (value[bit_index]) begin
        index = pos_t'(bit_index);
      end
    end
    return index;
  endfunction

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN,
    ST_FIT,
    ST_CURVE,
    ST_LAUNCH,
    ST_DIVIDE,
    ST_END
  } state_e;

  state_e state_r;

  // window, latched at the start
  logic [LAG_W-1:0] first_lag_r;
  logic [OFFSET_W-1:0] last_offset_r;
  logic [LAG_W-1:0] lowest_ref;
  logic [OFFSET_W-1:0] last_offset;
  logic [CAP_ADDR_W-1:0] word_mask;
  logic stream_start;

  // lags are modulo N, and the lowest REF sample of the first pass is -(first lag + 15)
  assign stream_start = i_start && state_r == ST_IDLE;
  assign lowest_ref = LAG_W'(0) - (LAG_W'(i_window.start) - LAG_W'(1)) - LAG_W'(PASS_LAGS - 1);
  assign last_offset = OFFSET_W'(i_window.lags) + OFFSET_W'(1);
  assign word_mask = CAP_ADDR_W'((1 << (int'(i_log2_n) - WORD_LSB)) - 1);

  always_ff @(posedge i_clk) begin
    if (stream_start) begin
      first_lag_r   <= LAG_W'(i_window.start) - LAG_W'(1);
      last_offset_r <= last_offset;
    end
  end

  // correlation of 16 lags per pass at the capture memory's word rate
  logic stream_busy;
  logic pass_done;
  logic signed [PASS_LAGS-1:0][1:0][CORR_W-1:0] pass_sum;

  ozk_obs_search_stream #(
      .PASS_LAGS(PASS_LAGS),
      .PASS_W   (PASS_W),
      .CORR_W   (CORR_W)
  ) u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (stream_start),
      .i_ref_base  (CAP_ADDR_W'(lowest_ref >> WORD_LSB)),
      .i_ref_offset(lowest_ref[WORD_LSB-1:0]),
      .i_word_mask (word_mask),
      .i_obs_mem   (i_obs_bank ? CAP_MEM_OBS1 : CAP_MEM_OBS0),
      .i_last_pass (PASS_W'(last_offset >> PASS_LAG_W)),
      .o_ref_req   (o_ref_req),
      .i_ref_rsp   (i_ref_rsp),
      .o_obs_req   (o_obs_req),
      .i_obs_rsp   (i_obs_rsp),
      .o_busy      (stream_busy),
      .o_pass_done (pass_done),
      .o_sum       (pass_sum)
  );

  // scan of each finished pass, one lag a clock, under the next pass
  logic scanning_r;
  logic [PASS_LAG_W-1:0] scan_r;
  logic [OFFSET_W-1:0] pass_offset_r;
  logic [OFFSET_W-1:0] scan_offset;
  logic scan_end;
  logic scan_final;

  assign scan_offset = pass_offset_r + OFFSET_W'(scan_r);
  assign scan_end = scanning_r && (scan_r == PASS_LAG_W'(PASS_LAGS - 1) || scan_offset == last_offset_r);
  assign scan_final = scan_end && scan_offset == last_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scanning_r <= 1'b0;
    end else if (pass_done) begin
      scanning_r <= 1'b1;
    end else if (scan_end) begin
      scanning_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_start) begin
      pass_offset_r <= '0;
    end else if (scan_end) begin
      pass_offset_r <= pass_offset_r + OFFSET_W'(PASS_LAGS);
    end
    if (!scanning_r) begin
      scan_r <= '0;
    end else begin
      scan_r <= scan_r + PASS_LAG_W'(1);
    end
  end

  // results of the fit
  logic divide_by_zero;
  logic fit_fail;
  logic divide_done;
  logic divide_busy;
  logic [DIV_NUM_W-1:0] quotient;
  logic fraction_negative_r;
  logic [OFFSET_W-1:0] best_offset_r;
  logic [LAG_W-1:0] best_lag;
  logic [SCAN_STAGES-1:0] scan_pipe_r;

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
            state_r <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (scan_final) begin
            state_r <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (scan_pipe_r == '0 && !stream_busy) begin
            state_r <= ST_FIT;
          end
        end

        ST_FIT: begin
          if (fit_fail) begin
            state_r <= ST_END;
            o_fail  <= 1'b1;
          end else begin
            state_r <= ST_CURVE;
          end
        end

        ST_CURVE: begin
          state_r <= ST_LAUNCH;
        end

        ST_LAUNCH: begin
          state_r <= ST_DIVIDE;
        end

        ST_DIVIDE: begin
          if (divide_done) begin
            state_r <= ST_END;
            o_done  <= 1'b1;
            if (divide_by_zero) begin
              o_delay <= ALIGN_DELAY_W'(best_lag);
              o_frac  <= '0;
            end else if (fraction_negative_r && quotient != '0) begin
              o_delay <= ALIGN_DELAY_W'(best_lag - LAG_W'(1));
              o_frac  <= ALIGN_FRAC_W'(0) - ALIGN_FRAC_W'(quotient);
            end else begin
              o_delay <= ALIGN_DELAY_W'(best_lag);
              o_frac  <= ALIGN_FRAC_W'(quotient);
            end
          end
        end

        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  assign o_busy = state_r != ST_IDLE;

  // |c|^2 of each lag as a 16-bit mantissa and an exponent
  function automatic pos_t mantissa_shift(input logic [1:0][CORR_MAG_W-1:0] magnitude);
    pos_t index;
    index = msb_index(magnitude[0] | magnitude[1]);
    return index > pos_t'(MANT_W - 1) ? index - pos_t'(MANT_W - 1) : '0;
  endfunction

  logic [SCAN_STAGES-1:0][OFFSET_W-1:0] scan_offset_r;
  logic [1:0][CORR_MAG_W-1:0] scan_mag_r;
  logic [1:0][CORR_MAG_W-1:0] shift_mag_r;
  pos_t scan_shift_r;
  logic [1:0][MANT_W-1:0] scan_mant_r;
  logic [1:0][SQUARE_W-1:0] scan_square_r;
  logic [LAG_POWER_W-1:0] scan_power_r;
  logic [LAG_POWER_W-1:0] msb_power_r;
  pos_t power_msb_r;
  logic [EXP_W-1:0] mant_exp_r;
  logic [EXP_W-1:0] square_exp_r;
  logic [EXP_W-1:0] power_exp_r;
  logic [EXP_W-1:0] msb_exp_r;
  power_t lag_power_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_pipe_r <= '0;
    end else begin
      scan_pipe_r <= {scan_pipe_r[SCAN_STAGES-2:0], scanning_r};
    end
  end

  always_ff @(posedge i_clk) begin
    scan_offset_r[0] <= scan_offset;
    for (int s = 1; s < SCAN_STAGES; s++) begin
      scan_offset_r[s] <= scan_offset_r[s-1];
    end

    // magnitude, shift, mantissa
    for (int c = 0; c < 2; c++) begin
      scan_mag_r[c] <= pass_sum[scan_r][c][CORR_MAG_W-1:0] ^ {CORR_MAG_W{pass_sum[scan_r][c][CORR_W-1]}};
      scan_mant_r[c] <= MANT_W'(shift_mag_r[c] >> scan_shift_r);
      scan_square_r[c] <= SQUARE_W'(scan_mant_r[c]) * SQUARE_W'(scan_mant_r[c]);
    end
    shift_mag_r <= scan_mag_r;
    scan_shift_r <= mantissa_shift(scan_mag_r);
    mant_exp_r <= EXP_W'(scan_shift_r) + EXP_W'(scan_shift_r);

    // power, then its own normalization
    scan_power_r <= LAG_POWER_W'(scan_square_r[0]) + LAG_POWER_W'(scan_square_r[1]);
    square_exp_r <= mant_exp_r;
    power_exp_r <= square_exp_r;
    msb_power_r <= scan_power_r;
    power_msb_r <= msb_index(CORR_MAG_W'(scan_power_r));
    msb_exp_r <= power_exp_r;
    lag_power_r.exponent <= msb_exp_r + EXP_W'(power_msb_r);
    lag_power_r.mantissa <= MANT_W'((CORR_MAG_W'(msb_power_r) << (pos_t'(CORR_MAG_W - 1) - power_msb_r))
        >> (CORR_MAG_W - MANT_W));
  end

  // peak and its two neighbours either side, in lag order over all passes
  power_t [HISTORY-1:0] history_r;
  power_t [HISTORY-1:0] peak_r;
  logic [2:0] after_peak_r;
  logic scan_valid;
  logic better;

  assign scan_valid = scan_pipe_r[SCAN_STAGES-1];
  assign better = lag_power_r > peak_r[CENTER];

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      history_r <= '0;
      peak_r <= '0;
      after_peak_r <= '0;
      best_offset_r <= '0;
    end else if (scan_valid) begin
      history_r <= {lag_power_r, history_r[HISTORY-1:1]};
      if (better) begin
        peak_r[CENTER] <= lag_power_r;
        peak_r[CENTER-1] <= history_r[HISTORY-1];
        peak_r[CENTER-2] <= history_r[HISTORY-2];
        peak_r[CENTER+1] <= '0;
        peak_r[CENTER+2] <= '0;
        best_offset_r <= scan_offset_r[SCAN_STAGES-1];
        after_peak_r <= 3'd1;
      end else if (after_peak_r == 3'd1 || after_peak_r == 3'd2) begin
        peak_r[CENTER+int'(after_peak_r)] <= lag_power_r;
        after_peak_r <= after_peak_r + 1'b1;
      end
    end
  end

  // parabola through the peak and its neighbours, mantissas on the peak exponent
  logic [HISTORY-1:0][MANT_W-1:0] aligned;
  logic [HISTORY-1:0][MANT_W-1:0] aligned_r;
  logic [DIFF_W:0] rise_r;
  logic [DIFF_W:0] rise_magnitude;
  // the fraction is rounded down, so the remainder is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIV_DEN_W-1:0] remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DIV_DEN_W-1:0] curvature_r;
  logic divide_start;

  always_comb begin
    for (int h = 0; h < HISTORY; h++) begin
      aligned[h] = peak_r[h].mantissa >> (peak_r[CENTER].exponent - peak_r[h].exponent);
      if (peak_r[CENTER].exponent - peak_r[h].exponent >= EXP_W'(MANT_W)) begin
        aligned[h] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_FIT) begin
      aligned_r <= aligned;
    end
    if (state_r == ST_CURVE) begin
      rise_r <= (DIFF_W + 1)'(aligned_r[CENTER+1]) - (DIFF_W + 1)'(aligned_r[CENTER-1]);
      curvature_r <= DIV_DEN_W'(4) * DIV_DEN_W'(aligned_r[CENTER])
          - DIV_DEN_W'(2) * DIV_DEN_W'(aligned_r[CENTER-1]) - DIV_DEN_W'(2) * DIV_DEN_W'(aligned_r[CENTER+1]);
    end
  end

  assign best_lag = first_lag_r + LAG_W'(best_offset_r);
  assign fit_fail = state_r == ST_FIT && (best_offset_r == '0 || best_offset_r == last_offset_r);
  assign divide_start = state_r == ST_LAUNCH;
  assign rise_magnitude = rise_r[DIFF_W] ? (DIFF_W + 1)'(0) - rise_r : rise_r;

  always_ff @(posedge i_clk) begin
    if (divide_start) begin
      fraction_negative_r <= rise_r[DIFF_W];
    end
  end

  ozk_seq_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (divide_start),
      .i_dividend   (DIV_NUM_W'(rise_magnitude) << ALIGN_FRAC_W),
      .i_divisor    (curvature_r),
      .o_busy       (divide_busy),
      .o_done       (divide_done),
      .o_quotient   (quotient),
      .o_remainder  (remainder),
      .o_div_by_zero(divide_by_zero)
  );

  // pattern at D - 1, D and D + 1 for the slip check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      o_pattern_valid <= 1'b0;
    end else if (state_r == ST_DIVIDE && divide_done) begin
      o_pattern_valid <= !divide_by_zero && (fraction_negative_r && quotient != '0
          ? aligned_r[0] != '0 : aligned_r[HISTORY-1] != '0);
      for (int l = 0; l < SLIP_LAGS; l++) begin
        o_pattern[l] <= fraction_negative_r && quotient != '0 ? aligned_r[l] : aligned_r[l+1];
      end
    end
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_window.lags != '0 && i_window.lags <= SEARCH_LAGS_W'(SEARCH_MAX_LAGS));

  a_scan_before_next_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_done |-> !scanning_r);

  a_pass_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_done |-> state_r == ST_RUN);

  a_divider_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divide_start |-> !divide_busy);

  a_fraction_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      divide_done && !divide_by_zero |-> quotient <= 1 << (ALIGN_FRAC_W - 1));
`endif

endmodule
