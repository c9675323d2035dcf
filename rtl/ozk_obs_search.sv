module ozk_obs_search
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input search_window_t i_window,
    input logic [3:0] i_log2_n,
    input logic i_obs_bank,

    output cap_req_t o_req,
    input  cap_rsp_t i_rsp,

    output logic o_busy,
    output logic o_done,
    output logic o_fail,
    output logic [ALIGN_DELAY_W-1:0] o_delay,
    output logic [ALIGN_FRAC_W-1:0] o_frac,
    output logic o_pattern_valid,
    output logic [SLIP_LAGS-1:0][SLIP_PATTERN_W-1:0] o_pattern
);

  localparam int WORD_LSB = $clog2(CAP_WORD_SAMPLES);
  localparam int SEARCH_WORDS = 128;
  localparam int WORD_COUNT_W = $clog2(SEARCH_WORDS);
  localparam int PASS_LAGS = 16;
  localparam int PASS_LAG_W = $clog2(PASS_LAGS);
  localparam int WINDOW_WORDS = 4;
  localparam int WINDOW_SAMPLES = WINDOW_WORDS * CAP_WORD_SAMPLES;
  localparam int LAG_W = CAP_INDEX_W;
  localparam int OFFSET_W = SEARCH_LAGS_W + 1;
  localparam int MULT_W = 2 * SAMPLE_W;
  localparam int CORR_W = 48;
  localparam int CORR_MAG_W = CORR_W - 1;
  localparam int POS_W = $clog2(CORR_W);
  localparam int MANT_W = 16;
  localparam int SQUARE_W = 2 * MANT_W;
  localparam int LAG_POWER_W = SQUARE_W + 1;
  localparam int EXP_W = 8;
  localparam int MAC_STAGES = 3;
  localparam int SCAN_STAGES = 4;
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
    ST_PRIME,
    ST_OBS,
    ST_MAC,
    ST_REF,
    ST_DRAIN,
    ST_SCAN,
    ST_FIT,
    ST_DIVIDE,
    ST_END
  } state_e;

  state_e state_r;

  // window, latched at the start
  logic [LAG_W-1:0] first_lag_r;
  logic [OFFSET_W-1:0] last_offset_r;
  logic [CAP_ADDR_W-1:0] word_mask_r;
  cap_mem_e obs_mem_r;

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == ST_IDLE) begin
      first_lag_r <= LAG_W'(i_window.start) - LAG_W'(1);
      last_offset_r <= OFFSET_W'(i_window.lags) + OFFSET_W'(1);
      word_mask_r <= CAP_ADDR_W'((1 << (int'(i_log2_n) - WORD_LSB)) - 1);
      obs_mem_r <= i_obs_bank ? CAP_MEM_OBS1 : CAP_MEM_OBS0;
    end
  end

  // pass position
  logic [OFFSET_W-1:0] pass_offset_r;
  logic [LAG_W-1:0] pass_lag;
  logic [WORD_COUNT_W-1:0] word_r;
  logic [2:0] prime_r;
  logic [2:0] sample_r;
  logic [WORD_LSB-1:0] window_offset_r;
  logic [CAP_ADDR_W-1:0] ref_word_r;
  logic [LAG_W-1:0] lowest_ref;

  // lags are modulo N; the lowest REF sample of word 0 is -(lag + 15)
  assign pass_lag   = first_lag_r + LAG_W'(pass_offset_r);
  assign lowest_ref = LAG_W'(0) - pass_lag - LAG_W'(PASS_LAGS - 1);

  // reads, one at a time, data taken CAP_RD_LATENCY clocks after the grant
  logic req_r;
  cap_mem_e req_mem_r;
  logic [CAP_ADDR_W-1:0] req_addr_r;
  logic [CAP_RD_LATENCY-1:0] read_pipe_r;
  logic read_back;
  logic waiting_r;

  assign read_back = read_pipe_r[CAP_RD_LATENCY-1] && i_rsp.rvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pipe_r <= '0;
    end else begin
      read_pipe_r <= {read_pipe_r[CAP_RD_LATENCY-2:0], req_r && i_rsp.gnt};
    end
  end

  assign o_req.req = req_r;
  assign o_req.we = 1'b0;
  assign o_req.mem = req_mem_r;
  assign o_req.addr = req_addr_r;
  assign o_req.wdata = '0;

  // REF window of four words and the OBS word
  logic [WINDOW_WORDS-1:0][REF_WORD_W-1:0] window_r;
  logic [OBS_WORD_W-1:0] obs_word_r;

  always_ff @(posedge i_clk) begin
    if (read_back && waiting_r) begin
      if (req_mem_r == CAP_MEM_REF) begin
        window_r <= {i_rsp.rdata[REF_WORD_W-1:0], window_r[WINDOW_WORDS-1:1]};
      end else begin
        obs_word_r <= i_rsp.rdata;
      end
    end
  end

  // scan results
  logic mac_idle;
  logic divide_by_zero;
  logic scan_last;
  logic [PASS_LAG_W:0] scan_r;
  logic fit_go;
  logic fit_fail;
  logic divide_done;
  logic [DIV_NUM_W-1:0] quotient;
  logic fraction_negative_r;
  logic [OFFSET_W-1:0] best_offset_r;
  logic [LAG_W-1:0] best_lag;
  logic fit_ready;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      req_r <= 1'b0;
      waiting_r <= 1'b0;
      o_done <= 1'b0;
      o_fail <= 1'b0;
    end else begin
      o_done <= 1'b0;
      o_fail <= 1'b0;
      if (req_r && i_rsp.gnt) begin
        req_r <= 1'b0;
      end
      if (read_back) begin
        waiting_r <= 1'b0;
      end

      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_PRIME;
            pass_offset_r <= '0;
            prime_r <= '0;
          end
        end

        ST_PRIME: begin
          if (!req_r && !waiting_r) begin
            if (prime_r == 3'(WINDOW_WORDS)) begin
              state_r <= ST_OBS;
            end else begin
              req_r <= 1'b1;
              waiting_r <= 1'b1;
              req_mem_r <= CAP_MEM_REF;
              req_addr_r <= (CAP_ADDR_W'(lowest_ref >> WORD_LSB) + CAP_ADDR_W'(prime_r)) & word_mask_r;
              prime_r <= prime_r + 1'b1;
            end
          end
          word_r <= '0;
          window_offset_r <= lowest_ref[WORD_LSB-1:0];
          ref_word_r <= (CAP_ADDR_W'(lowest_ref >> WORD_LSB) + CAP_ADDR_W'(WINDOW_WORDS)) & word_mask_r;
        end

        ST_OBS: begin
          if (!req_r && !waiting_r) begin
            req_r <= 1'b1;
            waiting_r <= 1'b1;
            req_mem_r <= obs_mem_r;
            req_addr_r <= CAP_ADDR_W'(word_r);
            state_r <= ST_MAC;
            sample_r <= '0;
          end
        end

        ST_MAC: begin
          if (!req_r && !waiting_r) begin
            sample_r <= sample_r + 1'b1;
            if (sample_r == 3'(CAP_WORD_SAMPLES - 1)) begin
              state_r <= word_r == WORD_COUNT_W'(SEARCH_WORDS - 1) ? ST_DRAIN : ST_REF;
            end
          end
        end

        ST_REF: begin
          req_r <= 1'b1;
          waiting_r <= 1'b1;
          req_mem_r <= CAP_MEM_REF;
          req_addr_r <= ref_word_r;
          ref_word_r <= (ref_word_r + 1'b1) & word_mask_r;
          word_r <= word_r + 1'b1;
          state_r <= ST_OBS;
        end

        ST_DRAIN: begin
          if (mac_idle) begin
            state_r <= ST_SCAN;
          end
        end

        ST_SCAN: begin
          if (scan_last) begin
            if (pass_offset_r + OFFSET_W'(PASS_LAGS) > last_offset_r) begin
              state_r <= ST_FIT;
            end else begin
              state_r <= ST_PRIME;
              pass_offset_r <= pass_offset_r + OFFSET_W'(PASS_LAGS);
              prime_r <= '0;
            end
          end
        end

        ST_FIT: begin
          if (fit_fail) begin
            state_r <= ST_END;
            o_fail  <= 1'b1;
          end else if (fit_go) begin
            state_r <= ST_DIVIDE;
          end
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

  // one OBS sample against 16 lags a clock
  logic mac_issue;
  logic [MAC_STAGES-1:0] mac_pipe_r;
  logic [WINDOW_SAMPLES*2*SAMPLE_W-1:0] window_flat;
  iq_t obs_sample;
  iq_t [PASS_LAGS-1:0] ref_sample;
  logic [WORD_LSB:0] slide;

  assign mac_issue = state_r == ST_MAC && !req_r && !waiting_r;
  assign mac_idle = mac_pipe_r == '0;
  assign window_flat = window_r;
  assign slide = (WORD_LSB + 1)'(window_offset_r) + (WORD_LSB + 1)'(sample_r);

  // the OBS sum keeps its top 16 bits
  assign obs_sample.i = obs_word_r[sample_r*2*ACC_W+2*ACC_W-SAMPLE_W+:SAMPLE_W];
  assign obs_sample.q = obs_word_r[sample_r*2*ACC_W+ACC_W-SAMPLE_W+:SAMPLE_W];

  // lag t of the pass reads REF at offset + sample + 15 - t of the window
  always_comb begin
    for (int t = 0; t < PASS_LAGS; t++) begin
      ref_sample[t] = window_flat[(int'(slide)+PASS_LAGS-1-t)*2*SAMPLE_W+:2*SAMPLE_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_pipe_r <= '0;
    end else begin
      mac_pipe_r <= {mac_pipe_r[MAC_STAGES-2:0], mac_issue};
    end
  end

  iq_t obs_operand_r;
  iq_t [PASS_LAGS-1:0] ref_operand_r;
  logic signed [PASS_LAGS-1:0][3:0][MULT_W-1:0] product_r;
  logic signed [PASS_LAGS-1:0][1:0][MULT_W:0] term_r;
  logic signed [PASS_LAGS-1:0][1:0][CORR_W-1:0] corr_r;

  always_ff @(posedge i_clk) begin
    if (mac_issue) begin
      obs_operand_r <= obs_sample;
      ref_operand_r <= ref_sample;
    end
    for (int t = 0; t < PASS_LAGS; t++) begin
      product_r[t][3] <= $signed(obs_operand_r.i) * $signed(ref_operand_r[t].i);
      product_r[t][2] <= $signed(obs_operand_r.q) * $signed(ref_operand_r[t].q);
      product_r[t][1] <= $signed(obs_operand_r.q) * $signed(ref_operand_r[t].i);
      product_r[t][0] <= $signed(obs_operand_r.i) * $signed(ref_operand_r[t].q);
      term_r[t][1] <= (MULT_W + 1)'($signed(
          product_r[t][3]
      )) + (MULT_W + 1)'($signed(
          product_r[t][2]
      ));
      term_r[t][0] <= (MULT_W + 1)'($signed(
          product_r[t][1]
      )) - (MULT_W + 1)'($signed(
          product_r[t][0]
      ));
    end
  end

  // The sums are cleared while the window is primed. Their high words settle
  // one clock after the last term, which is before the scan reads them.
  for (genvar t = 0; t < PASS_LAGS; t++) begin : g_lag
    for (genvar c = 0; c < 2; c++) begin : g_part
      ozk_obs_accumulator #(
          .TERM_W(MULT_W + 1),
          .SUM_W (CORR_W)
      ) u_sum (
          .i_clk  (i_clk),
          .i_clear(state_r == ST_PRIME),
          .i_valid(mac_pipe_r[MAC_STAGES-1]),
          .i_term (term_r[t][c]),
          .o_sum  (corr_r[t][c])
      );
    end
  end

  // |c|^2 of each lag of the pass, one a clock
  function automatic pos_t mantissa_shift(input logic [1:0][CORR_MAG_W-1:0] magnitude);
    pos_t index;
    index = msb_index(magnitude[0] | magnitude[1]);
    return index > pos_t'(MANT_W - 1) ? index - pos_t'(MANT_W - 1) : '0;
  endfunction

  logic [SCAN_STAGES-1:0] scan_pipe_r;
  logic [SCAN_STAGES-1:0][OFFSET_W-1:0] scan_offset_r;
  logic [1:0][CORR_MAG_W-1:0] scan_mag_r;
  logic [1:0][MANT_W-1:0] scan_mant_r;
  logic [LAG_POWER_W-1:0] scan_power_r;
  logic [EXP_W-1:0] mant_exp_r;
  logic [EXP_W-1:0] power_exp_r;
  power_t lag_power_r;
  pos_t power_msb;
  pos_t scan_shift;

  assign scan_last = state_r == ST_SCAN && scan_r == (PASS_LAG_W + 1)'(PASS_LAGS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != ST_SCAN) begin
      scan_r <= '0;
    end else begin
      scan_r <= scan_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_pipe_r <= '0;
    end else begin
      scan_pipe_r <= {
        scan_pipe_r[SCAN_STAGES-2:0],
        state_r == ST_SCAN && pass_offset_r + OFFSET_W'(scan_r) <= last_offset_r
      };
    end
  end

  assign scan_shift = mantissa_shift(scan_mag_r);
  assign power_msb  = msb_index(CORR_MAG_W'(scan_power_r));

  always_ff @(posedge i_clk) begin
    scan_offset_r[0] <= pass_offset_r + OFFSET_W'(scan_r);
    for (int s = 1; s < SCAN_STAGES; s++) begin
      scan_offset_r[s] <= scan_offset_r[s-1];
    end
    for (int c = 0; c < 2; c++) begin
      scan_mag_r[c] <= corr_r[scan_r[PASS_LAG_W-1:0]][c][CORR_MAG_W-1:0]
          ^ {CORR_MAG_W{corr_r[scan_r[PASS_LAG_W-1:0]][c][CORR_W-1]}};
      scan_mant_r[c] <= MANT_W'(scan_mag_r[c] >> scan_shift);
    end
    mant_exp_r <= EXP_W'(scan_shift) + EXP_W'(scan_shift);
    scan_power_r <= LAG_POWER_W'(SQUARE_W'(scan_mant_r[0]) * SQUARE_W'(scan_mant_r[0]))
        + LAG_POWER_W'(SQUARE_W'(scan_mant_r[1]) * SQUARE_W'(scan_mant_r[1]));
    power_exp_r <= mant_exp_r;
    lag_power_r.exponent <= power_exp_r + EXP_W'(power_msb);
    lag_power_r.mantissa <= MANT_W'((CORR_MAG_W'(scan_power_r) << (pos_t'(CORR_MAG_W - 1) - power_msb))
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
  logic [DIFF_W:0] rise;
  logic [DIFF_W:0] rise_magnitude;
  // the fraction is rounded down, so the remainder is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIV_DEN_W-1:0] remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DIV_DEN_W-1:0] curvature;
  logic divide_start;
  logic divide_busy;

  always_comb begin
    for (int h = 0; h < HISTORY; h++) begin
      aligned[h] = peak_r[h].mantissa >> (peak_r[CENTER].exponent - peak_r[h].exponent);
      if (peak_r[CENTER].exponent - peak_r[h].exponent >= EXP_W'(MANT_W)) begin
        aligned[h] = '0;
      end
    end
  end

  assign best_lag = first_lag_r + LAG_W'(best_offset_r);
  assign fit_ready = state_r == ST_FIT && scan_pipe_r == '0 && !divide_busy;
  assign fit_fail = fit_ready && (best_offset_r == '0 || best_offset_r == last_offset_r);
  assign fit_go = fit_ready && !fit_fail;
  assign divide_start = fit_go;
  assign rise = (DIFF_W + 1)'(aligned[CENTER+1]) - (DIFF_W + 1)'(aligned[CENTER-1]);
  assign rise_magnitude = rise[DIFF_W] ? (DIFF_W + 1)'(0) - rise : rise;
  assign curvature = DIV_DEN_W'(4) * DIV_DEN_W'(aligned[CENTER]) - DIV_DEN_W'(2) * DIV_DEN_W'(aligned[CENTER-1])
      - DIV_DEN_W'(2) * DIV_DEN_W'(aligned[CENTER+1]);

  always_ff @(posedge i_clk) begin
    if (divide_start) begin
      fraction_negative_r <= rise[DIFF_W];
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
      .i_divisor    (curvature),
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
          ? aligned[0] != '0 : aligned[HISTORY-1] != '0);
      for (int l = 0; l < SLIP_LAGS; l++) begin
        o_pattern[l] <= fraction_negative_r && quotient != '0 ? aligned[l] : aligned[l+1];
      end
    end
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_window.lags != '0 && i_window.lags <= SEARCH_LAGS_W'(SEARCH_MAX_LAGS));

  a_read_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_pipe_r[CAP_RD_LATENCY-1] |-> i_rsp.rvalid);

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r |-> waiting_r);

  a_fraction_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      divide_done && !divide_by_zero |-> quotient <= 1 << (ALIGN_FRAC_W - 1));
`endif

endmodule
