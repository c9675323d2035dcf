module ozk_obs_slip
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_abort,
    input cap_mode_e i_mode,
    input logic i_known,
    input logic [ALIGN_DELAY_W-1:0] i_delay,
    input logic [3:0] i_log2_n,
    input logic [SLIP_LAGS-1:0][SLIP_PATTERN_W-1:0] i_pattern,
    input logic [15:0] i_coherence,

    input logic i_rep_valid,
    input logic i_rep_first,
    input logic i_rep_last,
    input logic [CAP_INDEX_W-1:0] i_rep_index,

    input logic i_word_valid,
    input logic i_word_summed,
    input logic [CAP_WORD_SAMPLES*2*ORX_W-1:0] i_orx_word,
    input logic [OBS_WORD_W-1:0] i_sum_word,

    output cap_req_t o_ref_req,
    input  cap_rsp_t i_ref_rsp,
    output logic     o_ref_active,

    output logic o_slip
);

  localparam int WORD_LSB = $clog2(CAP_WORD_SAMPLES);
  localparam int WORD_DELAY = 7;
  localparam int TAIL_WORDS = 4;
  localparam int USED = CAP_WORD_SAMPLES;
  localparam int WINDOW = CAP_WORD_SAMPLES + 2;
  localparam int PHASES = SLIP_LAGS + 1;
  localparam int ENERGY_PHASE = SLIP_LAGS;
  localparam int OPERAND_W = SAMPLE_W;
  localparam int MULT_W = 2 * OPERAND_W;
  localparam int TERM_W = MULT_W + 1;
  localparam int SPLIT_HIGH_W = 4;
  localparam int CORR_W = 48;
  localparam int CORR_MAG_W = CORR_W - 1;
  localparam int POS_W = $clog2(CORR_W);
  localparam int MANT_W = 16;
  localparam int SQUARE_W = 2 * MANT_W;
  localparam int LAG_POWER_W = SQUARE_W + 1;
  localparam int SCORE_W = SQUARE_W + SLIP_PATTERN_W;
  localparam int EXP_W = POS_W + 3;
  localparam int LOW_W = 32;
  localparam int HIGH_W = CORR_W - LOW_W;
  localparam int DECISION_STAGES = 10;
  localparam int OPERAND_STAGES = 6;

  typedef logic [POS_W-1:0] pos_t;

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

  function automatic pos_t mantissa_shift(input pos_t index);
    return index > pos_t'(MANT_W - 1) ? index - pos_t'(MANT_W - 1) : '0;
  endfunction

  // latched at the capture start
  logic use_ref_r;
  logic use_sum_r;
  logic [ALIGN_DELAY_W-1:0] delay_r;
  logic [CAP_ADDR_W-1:0] word_mask_r;
  logic [CAP_INDEX_W-WORD_LSB-1:0] last_word_r;
  logic [WORD_LSB:0] ref_offset_r;
  logic [SLIP_LAGS-1:0][SLIP_PATTERN_W-1:0] pattern_r;
  logic [15:0] coherence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_ref_r <= 1'b0;
      use_sum_r <= 1'b0;
    end else if (i_start) begin
      use_ref_r <= i_mode != CAP_MODE_REFERENCE && i_known;
      use_sum_r <= i_mode == CAP_MODE_AVERAGED && !i_known;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      delay_r <= i_delay;
      word_mask_r <= CAP_ADDR_W'((1 << (int'(i_log2_n) - WORD_LSB)) - 1);
      last_word_r <= (CAP_INDEX_W - WORD_LSB)'((1 << (int'(i_log2_n) - WORD_LSB)) - TAIL_WORDS - 1);
      ref_offset_r <= (WORD_LSB + 1)'(CAP_WORD_SAMPLES) - (WORD_LSB + 1)'(i_delay[WORD_LSB-1:0]);
      pattern_r <= i_pattern;
      coherence_r <= i_coherence;
    end
  end

  // words of a repetition
  logic word_start;
  logic [CAP_INDEX_W-WORD_LSB-1:0] word_count_r;
  logic word_used;
  logic [WORD_DELAY-1:0] used_pipe_r;

  assign word_start = i_rep_valid && i_rep_index[WORD_LSB-1:0] == '0;
  assign word_used = word_start && (use_ref_r || use_sum_r)
      && (i_rep_first || word_count_r <= last_word_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      word_count_r <= '0;
      used_pipe_r  <= '0;
    end else begin
      if (word_start) begin
        word_count_r <= i_rep_first ? (CAP_INDEX_W - WORD_LSB)'(1) : word_count_r + 1'b1;
      end
      used_pipe_r <= {used_pipe_r[WORD_DELAY-2:0], word_used};
    end
  end

  // REF word holding sample index + 7 - D, the last one the window needs
  logic ref_req_r;
  logic [CAP_ADDR_W-1:0] ref_addr_r;
  logic [CAP_INDEX_W-WORD_LSB-1:0] ref_word;
  logic [REF_WORD_W-1:0] ref_new_r;
  logic [REF_WORD_W-1:0] ref_old_r;

  assign ref_word = i_rep_index[CAP_INDEX_W-1:WORD_LSB] - (delay_r >> WORD_LSB);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_req_r <= 1'b0;
    end else if (word_start && use_ref_r) begin
      ref_req_r <= 1'b1;
    end else if (i_ref_rsp.gnt) begin
      ref_req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_start && use_ref_r) begin
      ref_addr_r <= ref_word & word_mask_r;
    end
    if (i_ref_rsp.rvalid) begin
      ref_old_r <= ref_new_r;
      ref_new_r <= i_ref_rsp.rdata[REF_WORD_W-1:0];
    end
  end

  assign o_ref_req.req = ref_req_r;
  assign o_ref_req.we = 1'b0;
  assign o_ref_req.mem = CAP_MEM_REF;
  assign o_ref_req.addr = ref_addr_r;
  assign o_ref_req.wdata = '0;
  assign o_ref_active = use_ref_r;

  // Operands of one word, taken on the clock the capture adds the next one.
  // Lag -1 at sample 7 needs the first window sample of the next word, so
  // every word waits one word in next_window_r and next_orx_r.
  logic [2*REF_WORD_W-1:0] ref_pair_words;
  logic [REF_WORD_W-1:0] ref_window;
  iq_t [CAP_WORD_SAMPLES-1:0] window_in;
  iq_t [CAP_WORD_SAMPLES-1:0] next_window_r;
  logic [CAP_WORD_SAMPLES*2*ORX_W-1:0] next_orx_r;
  iq_t tail_r;
  iq_t [WINDOW-1:0] window_r;
  iq_t [CAP_WORD_SAMPLES-1:0] orx_r;
  logic load;
  logic [1:0] held_words_r;
  logic run;
  logic [1:0] phase_r;
  logic phase_run_r;

  assign ref_pair_words = {ref_new_r, ref_old_r};
  assign ref_window = ref_pair_words[ref_offset_r*2*SAMPLE_W+:REF_WORD_W];
  assign load = used_pipe_r[WORD_DELAY-1] && i_word_valid && (use_ref_r || i_word_summed);
  assign run = load && held_words_r == 2'd2;

  always_comb begin
    for (int s = 0; s < CAP_WORD_SAMPLES; s++) begin
      if (use_ref_r) begin
        window_in[s] = ref_window[s*2*SAMPLE_W+:2*SAMPLE_W];
      end else begin
        // the committed sum keeps its top 16 bits
        window_in[s].i = i_sum_word[s*2*ACC_W+2*ACC_W-SAMPLE_W+:SAMPLE_W];
        window_in[s].q = i_sum_word[s*2*ACC_W+ACC_W-SAMPLE_W+:SAMPLE_W];
      end
    end
  end

  // Word 0 is loaded only for its last window sample, which always comes
  // from the newer REF word of the pair.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_rep_first) begin
      held_words_r <= '0;
    end else if (load && held_words_r != 2'd2) begin
      held_words_r <= held_words_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      next_window_r <= window_in;
      next_orx_r <= i_orx_word;
      tail_r <= next_window_r[CAP_WORD_SAMPLES-1];
      window_r <= {window_in[0], next_window_r, tail_r};
      for (int s = 0; s < CAP_WORD_SAMPLES; s++) begin
        orx_r[s].i <= SAMPLE_W'($signed(next_orx_r[s*2*ORX_W+ORX_W+:ORX_W]));
        orx_r[s].q <= SAMPLE_W'($signed(next_orx_r[s*2*ORX_W+:ORX_W]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      phase_run_r <= 1'b0;
    end else if (run) begin
      phase_r <= '0;
      phase_run_r <= 1'b1;
    end else if (phase_run_r) begin
      phase_r <= phase_r + 1'b1;
      phase_run_r <= phase_r != 2'(PHASES - 1);
    end
  end

  // one lag a clock, then the two energies
  logic signed [USED-1:0][3:0][OPERAND_W-1:0] left_r;
  logic signed [USED-1:0][3:0][OPERAND_W-1:0] right_r;
  logic [OPERAND_STAGES-1:0] operand_valid_r;
  logic [OPERAND_STAGES-1:0][1:0] operand_phase_r;

  iq_t [USED-1:0] lagged;

  // window_r[j + 1] holds w(j), so window_r[0] and window_r[9] are the
  // neighbouring words' samples
  always_comb begin
    for (int j = 0; j < USED; j++) begin
      case (phase_r)
        2'd0: lagged[j] = window_r[j+2];
        2'd1: lagged[j] = window_r[j+1];
        default: lagged[j] = window_r[j];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < USED; j++) begin
      if (phase_r == 2'(ENERGY_PHASE)) begin
        left_r[j]  <= {orx_r[j].i, orx_r[j].q, window_r[j+1].i, window_r[j+1].q};
        right_r[j] <= {orx_r[j].i, orx_r[j].q, window_r[j+1].i, window_r[j+1].q};
      end else begin
        // lag l pairs y(j) with the window sample j - l, phase 0 being l = -1
        left_r[j]  <= {orx_r[j].i, orx_r[j].q, orx_r[j].q, orx_r[j].i};
        right_r[j] <= {lagged[j].i, lagged[j].q, lagged[j].i, lagged[j].q};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_valid_r <= '0;
    end else begin
      operand_valid_r <= {operand_valid_r[OPERAND_STAGES-2:0], phase_run_r};
    end
  end

  always_ff @(posedge i_clk) begin
    operand_phase_r <= {operand_phase_r[OPERAND_STAGES-2:0], phase_r};
  end

  // products, per-sample terms, sums
  logic signed [USED-1:0][3:0][MULT_W-1:0] product_r;
  logic signed [USED-1:0][1:0][TERM_W-1:0] term_r;
  logic [3:0][1:0][LOW_W:0] part_low_r;
  logic signed [3:0][1:0][SPLIT_HIGH_W-1:0] part_high_r;
  logic [1:0][LOW_W:0] front_low_r;
  logic signed [1:0][SPLIT_HIGH_W-1:0] front_high_r;
  logic [1:0][LOW_W:0] back_low_r;
  logic signed [1:0][SPLIT_HIGH_W-1:0] back_high_r;
  logic [1:0][LOW_W:0] total_low_r;
  logic signed [1:0][SPLIT_HIGH_W-1:0] total_high_r;
  logic [1:0][HIGH_W-1:0] total_upper;

  function automatic logic signed [SPLIT_HIGH_W-1:0] high_of(logic [TERM_W-1:0] term);
    return SPLIT_HIGH_W'($signed(term) >>> LOW_W);
  endfunction

  function automatic logic signed [SPLIT_HIGH_W-1:0] carries(logic [LOW_W:0] left,
                                                             logic [LOW_W:0] right);
    return SPLIT_HIGH_W'(left[LOW_W]) + SPLIT_HIGH_W'(right[LOW_W]);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < USED; j++) begin
      for (int k = 0; k < 4; k++) begin
        product_r[j][k] <= $signed(left_r[j][k]) * $signed(right_r[j][k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < USED; j++) begin
      term_r[j][1] <= TERM_W'($signed(product_r[j][3])) + TERM_W'($signed(product_r[j][2]));
      if (operand_phase_r[1] == 2'(ENERGY_PHASE)) begin
        term_r[j][0] <= TERM_W'($signed(product_r[j][1])) + TERM_W'($signed(product_r[j][0]));
      end else begin
        term_r[j][0] <= TERM_W'($signed(product_r[j][1])) - TERM_W'($signed(product_r[j][0]));
      end
    end
  end

  // The tree adds 32 low bits per stage and carries the bits above them in a
  // short high part, so that no add is wider than 32 bits.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 2; c++) begin
        part_low_r[p][c] <= {1'b0, term_r[2*p][c][LOW_W-1:0]} + {1'b0, term_r[2*p+1][c][LOW_W-1:0]};
        part_high_r[p][c] <= high_of(term_r[2*p][c]) + high_of(term_r[2*p+1][c]);
      end
    end
    for (int c = 0; c < 2; c++) begin
      front_low_r[c] <= {1'b0, part_low_r[0][c][LOW_W-1:0]} + {1'b0, part_low_r[1][c][LOW_W-1:0]};
      front_high_r[c] <= part_high_r[0][c] + part_high_r[1][c] + carries(
          part_low_r[0][c], part_low_r[1][c]
      );
      back_low_r[c] <= {1'b0, part_low_r[2][c][LOW_W-1:0]} + {1'b0, part_low_r[3][c][LOW_W-1:0]};
      back_high_r[c] <= part_high_r[2][c] + part_high_r[3][c] + carries(
          part_low_r[2][c], part_low_r[3][c]
      );
      total_low_r[c] <= {1'b0, front_low_r[c][LOW_W-1:0]} + {1'b0, back_low_r[c][LOW_W-1:0]};
      total_high_r[c] <= front_high_r[c] + back_high_r[c] + carries(front_low_r[c], back_low_r[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      total_upper[c] = HIGH_W'($signed(total_high_r[c])) + HIGH_W'(total_low_r[c][LOW_W]);
    end
  end

  // Accumulators for the real and imaginary part per lag, then the y and
  // window energies. Each adds 32 low bits a clock and takes their carry
  // into its upper word one clock later.
  logic [PHASES-1:0][1:0][LOW_W:0] acc_low_sum;
  logic [PHASES-1:0][1:0][LOW_W-1:0] acc_low_r;
  logic [PHASES-1:0][1:0] acc_carry_r;
  logic [PHASES-1:0][1:0][HIGH_W-1:0] acc_upper_r;
  logic [PHASES-1:0][1:0][HIGH_W-1:0] acc_high_r;
  logic [PHASES-1:0][1:0][CORR_W-1:0] acc;
  logic [PHASES-1:0] acc_take;

  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      acc_take[phase] = operand_valid_r[OPERAND_STAGES-1] && operand_phase_r[OPERAND_STAGES-1] == 2'(phase);
      for (int c = 0; c < 2; c++) begin
        acc_low_sum[phase][c] = {1'b0, acc_low_r[phase][c]} + {1'b0, total_low_r[c][LOW_W-1:0]};
        acc[phase][c] = {
          acc_high_r[phase][c] + acc_upper_r[phase][c] + HIGH_W'(acc_carry_r[phase][c]),
          acc_low_r[phase][c]
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int phase = 0; phase < PHASES; phase++) begin
      for (int c = 0; c < 2; c++) begin
        if (i_rep_first) begin
          acc_low_r[phase][c]   <= '0;
          acc_carry_r[phase][c] <= 1'b0;
          acc_upper_r[phase][c] <= '0;
          acc_high_r[phase][c]  <= '0;
        end else begin
          if (acc_take[phase]) begin
            acc_low_r[phase][c]   <= acc_low_sum[phase][c][LOW_W-1:0];
            acc_carry_r[phase][c] <= acc_low_sum[phase][c][LOW_W];
            acc_upper_r[phase][c] <= total_upper[c];
          end else begin
            acc_carry_r[phase][c] <= 1'b0;
            acc_upper_r[phase][c] <= '0;
          end
          acc_high_r[phase][c] <= acc_high_r[phase][c] + acc_upper_r[phase][c]
              + HIGH_W'(acc_carry_r[phase][c]);
        end
      end
    end
  end

  // decision, a fixed number of clocks after the last pair
  logic [DECISION_STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[DECISION_STAGES-2:0], i_rep_last && (use_ref_r || use_sum_r)};
    end
  end

  // magnitudes, ones' complement for negative parts
  logic [SLIP_LAGS-1:0][1:0][CORR_MAG_W-1:0] corr_mag_r;
  logic [CORR_MAG_W-1:0] y_energy_r;
  logic [CORR_MAG_W-1:0] w_energy_r;

  always_ff @(posedge i_clk) begin
    if (i_rep_last) begin
      for (int l = 0; l < SLIP_LAGS; l++) begin
        for (int c = 0; c < 2; c++) begin
          corr_mag_r[l][c] <= acc[l][c][CORR_MAG_W-1:0] ^ {CORR_MAG_W{acc[l][c][CORR_W-1]}};
        end
      end
      y_energy_r <= acc[ENERGY_PHASE][1][CORR_MAG_W-1:0];
      w_energy_r <= acc[ENERGY_PHASE][0][CORR_MAG_W-1:0];
    end
  end

  // leading ones
  logic [CORR_MAG_W-1:0] corr_any;
  pos_t corr_shift_r;
  pos_t y_shift_r;
  pos_t w_shift_r;

  always_comb begin
    corr_any = '0;
    for (int l = 0; l < SLIP_LAGS; l++) begin
      corr_any |= corr_mag_r[l][0] | corr_mag_r[l][1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      corr_shift_r <= mantissa_shift(msb_index(corr_any));
      y_shift_r <= mantissa_shift(msb_index(y_energy_r));
      w_shift_r <= mantissa_shift(msb_index(w_energy_r));
    end
  end

  // 16-bit mantissas
  logic [SLIP_LAGS-1:0][1:0][MANT_W-1:0] corr_mant_r;
  logic [MANT_W-1:0] y_mant_r;
  logic [MANT_W-1:0] w_mant_r;
  logic [EXP_W-1:0] rhs_exp_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      for (int l = 0; l < SLIP_LAGS; l++) begin
        for (int c = 0; c < 2; c++) begin
          corr_mant_r[l][c] <= MANT_W'(corr_mag_r[l][c] >> corr_shift_r);
        end
      end
      y_mant_r  <= MANT_W'(y_energy_r >> y_shift_r);
      w_mant_r  <= MANT_W'(w_energy_r >> w_shift_r);
      rhs_exp_r <= EXP_W'(y_shift_r) + EXP_W'(w_shift_r) + EXP_W'(1);
    end
  end

  // squares and the energy product
  logic [SLIP_LAGS-1:0][1:0][SQUARE_W-1:0] corr_square_r;
  logic [MANT_W-1:0] energy_product_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      for (int l = 0; l < SLIP_LAGS; l++) begin
        for (int c = 0; c < 2; c++) begin
          corr_square_r[l][c] <= corr_mant_r[l][c] * corr_mant_r[l][c];
        end
      end
      energy_product_r <= MANT_W'((SQUARE_W'(y_mant_r) * SQUARE_W'(w_mant_r)) >> MANT_W);
    end
  end

  // |c|^2 per lag, and the coherence limit scaled by 2^(rhs_exp - 16) relative to it
  logic [SLIP_LAGS-1:0][LAG_POWER_W-1:0] power_r;
  logic [SQUARE_W-1:0] limit_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[3]) begin
      for (int l = 0; l < SLIP_LAGS; l++) begin
        power_r[l] <= LAG_POWER_W'(corr_square_r[l][0]) + LAG_POWER_W'(corr_square_r[l][1]);
      end
      limit_r <= coherence_r * energy_product_r;
    end
  end

  // squared lag powers, the largest lag power and the leading one of the limit
  localparam int LAG_EARLY = 0;
  localparam int LAG_CENTER = 1;
  localparam int LAG_LATE = 2;
  localparam int WIDE_W = LAG_POWER_W + 1;

  logic [SLIP_LAGS-1:0][SQUARE_W-1:0] power_square_r;
  logic early_over_center;
  logic late_over_center;
  logic late_over_early;
  logic [LAG_POWER_W-1:0] peak_power;
  logic [LAG_POWER_W-1:0] peak_power_r;
  pos_t limit_msb_r;
  logic limit_zero_r;

  assign early_over_center = power_r[LAG_EARLY] > power_r[LAG_CENTER];
  assign late_over_center  = power_r[LAG_LATE] > power_r[LAG_CENTER];
  assign late_over_early   = power_r[LAG_LATE] > power_r[LAG_EARLY];

  always_comb begin
    if (late_over_center && late_over_early) begin
      peak_power = power_r[LAG_LATE];
    end else if (early_over_center) begin
      peak_power = power_r[LAG_EARLY];
    end else begin
      peak_power = power_r[LAG_CENTER];
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[4]) begin
      for (int l = 0; l < SLIP_LAGS; l++) begin
        power_square_r[l] <= power_r[l][LAG_POWER_W-1-:MANT_W] * power_r[l][LAG_POWER_W-1-:MANT_W];
      end
      peak_power_r <= peak_power;
      limit_msb_r  <= msb_index(CORR_MAG_W'(limit_r));
      limit_zero_r <= limit_r == '0;
    end
  end

  // leading one of the largest lag power
  pos_t peak_msb_r;
  logic peak_zero_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[5]) begin
      peak_msb_r  <= msb_index(CORR_MAG_W'(peak_power_r));
      peak_zero_r <= peak_power_r == '0;
    end
  end

  // largest lag power against the limit, both as leading-one exponent and mantissa
  logic [ EXP_W-1:0] peak_exp_r;
  logic [ EXP_W-1:0] limit_exp_r;
  logic [WIDE_W-1:0] peak_norm_r;
  logic [WIDE_W-1:0] limit_norm_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[5]) begin
      limit_exp_r  <= EXP_W'(limit_msb_r) + rhs_exp_r;
      limit_norm_r <= WIDE_W'(limit_r) << (pos_t'(WIDE_W - 1) - limit_msb_r);
    end
    if (stage_r[6]) begin
      peak_exp_r  <= EXP_W'(peak_msb_r) + EXP_W'(corr_shift_r) + EXP_W'(corr_shift_r);
      peak_norm_r <= WIDE_W'(peak_power_r) << (pos_t'(WIDE_W - 1) - peak_msb_r);
    end
  end

  logic coherent_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[7]) begin
      coherent_r <= !peak_zero_r && (limit_zero_r || peak_exp_r > limit_exp_r
          || peak_exp_r == limit_exp_r && peak_norm_r > limit_norm_r);
    end
  end

  // Match against the stored pattern, shifted one sample either way. Each
  // 32x16 score is formed from two 16x16 halves, joined on the next clock.
  localparam int SCORES = 4;
  localparam int SCORE_LATE_SHIFTED = 0;
  localparam int SCORE_LATE_KEPT = 1;
  localparam int SCORE_EARLY_SHIFTED = 2;
  localparam int SCORE_EARLY_KEPT = 3;
  localparam int HALF_W = SQUARE_W / 2;
  localparam int SCORE_HIGH_W = SCORE_W - HALF_W;

  logic [SCORES-1:0][SQUARE_W-1:0] score_power;
  logic [SCORES-1:0][SLIP_PATTERN_W-1:0] score_pattern;
  logic [SCORES-1:0][SQUARE_W-1:0] score_low_r;
  logic [SCORES-1:0][SQUARE_W-1:0] score_high_r;
  logic [SCORES-1:0][SCORE_W-1:0] score_r;

  always_comb begin
    score_power[SCORE_LATE_SHIFTED] = power_square_r[LAG_LATE];
    score_pattern[SCORE_LATE_SHIFTED] = pattern_r[LAG_EARLY];
    score_power[SCORE_LATE_KEPT] = power_square_r[LAG_CENTER];
    score_pattern[SCORE_LATE_KEPT] = pattern_r[LAG_LATE];
    score_power[SCORE_EARLY_SHIFTED] = power_square_r[LAG_EARLY];
    score_pattern[SCORE_EARLY_SHIFTED] = pattern_r[LAG_LATE];
    score_power[SCORE_EARLY_KEPT] = power_square_r[LAG_CENTER];
    score_pattern[SCORE_EARLY_KEPT] = pattern_r[LAG_EARLY];
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[6]) begin
      for (int k = 0; k < SCORES; k++) begin
        score_low_r[k]  <= score_power[k][HALF_W-1:0] * score_pattern[k];
        score_high_r[k] <= score_power[k][SQUARE_W-1:HALF_W] * score_pattern[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[7]) begin
      for (int k = 0; k < SCORES; k++) begin
        score_r[k] <= {
          score_high_r[k] + SCORE_HIGH_W'(score_low_r[k][SQUARE_W-1:HALF_W]),
          score_low_r[k][HALF_W-1:0]
        };
      end
    end
  end

  // 48-bit comparisons from their upper 32 and lower 16 bits
  logic late_high_more_r;
  logic late_high_same_r;
  logic late_low_more_r;
  logic early_high_more_r;
  logic early_high_same_r;
  logic early_low_more_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[8]) begin
      late_high_more_r <= score_r[SCORE_LATE_SHIFTED][SCORE_W-1:HALF_W]
          > score_r[SCORE_LATE_KEPT][SCORE_W-1:HALF_W];
      late_high_same_r <= score_r[SCORE_LATE_SHIFTED][SCORE_W-1:HALF_W]
          == score_r[SCORE_LATE_KEPT][SCORE_W-1:HALF_W];
      late_low_more_r <= score_r[SCORE_LATE_SHIFTED][HALF_W-1:0] > score_r[SCORE_LATE_KEPT][HALF_W-1:0];
      early_high_more_r <= score_r[SCORE_EARLY_SHIFTED][SCORE_W-1:HALF_W]
          > score_r[SCORE_EARLY_KEPT][SCORE_W-1:HALF_W];
      early_high_same_r <= score_r[SCORE_EARLY_SHIFTED][SCORE_W-1:HALF_W]
          == score_r[SCORE_EARLY_KEPT][SCORE_W-1:HALF_W];
      early_low_more_r <= score_r[SCORE_EARLY_SHIFTED][HALF_W-1:0] > score_r[SCORE_EARLY_KEPT][HALF_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_rep_first) begin
      o_slip <= 1'b0;
    end else if (stage_r[9] && coherent_r
        && (late_high_more_r || late_high_same_r && late_low_more_r
            || early_high_more_r || early_high_same_r && early_low_more_r)) begin
      o_slip <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_word_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      used_pipe_r[WORD_DELAY-1] |-> i_word_valid);

  a_ref_not_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_req_r && !i_ref_rsp.gnt |-> !(word_start && use_ref_r));

  a_engine_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run |-> !phase_run_r || phase_r == 2'(PHASES - 1));

  a_decided_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rep_last |-> !(|stage_r) && !phase_run_r && operand_valid_r == '0);
`endif

endmodule
