module ozk_correlator
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                               i_start,
    input  logic                               i_abort,
    input  logic                               i_gram,
    input  logic                               i_rhs,
    input  cap_mem_e                           i_rhs_mem,
    input  logic        [                 3:0] i_log2_n,
    input  branch_cfg_t [    MAX_BRANCHES-1:0] i_branch_cfg,
    input  coeff_map_t  [          COEFFS-1:0] i_coeff_map,
    output logic                               o_busy,
    output logic                               o_done,
    output logic        [     CORR_PASS_W-1:0] o_pass_index,
    output logic        [CORR_SAT_COUNT_W-1:0] o_sat_count,
    output col_shift_t  [          COEFFS-1:0] o_col_shift,

    output cap_req_t o_cap_req,
    input  cap_rsp_t i_cap_rsp,

    output logic                     o_gram_we,
    output logic   [GRAM_ADDR_W-1:0] o_gram_addr,
    output cfp32_t                   o_gram_wdata
);

  localparam int ACCUMULATOR_W = 48;
  localparam int TILE = 8;
  localparam int RHS_COLS = COEFFS / TILE;
  localparam int COUNT_W = CAP_INDEX_W + 1;
  localparam int LOG2_WORD_SAMPLES = $clog2(CAP_WORD_SAMPLES);
  localparam int READ_LATENCY = 2 + FP_FROM_FIXED_LATENCY;
  localparam int DRAIN_CLOCKS = 32;
  localparam int DRAIN_W = $clog2(DRAIN_CLOCKS + 1);
  localparam int GRAM_FRAC = 2 * (SAMPLE_W - 1);
  localparam int RHS_FRAC = SAMPLE_W - 1 + ADAPT_W - 2;
  localparam logic [CORR_PASS_W-1:0] RHS_PASS = CORR_PASS_W'(CORR_GRAM_PASSES);
  localparam logic [CORR_PASS_W-1:0] LAST_GRAM_PASS = CORR_PASS_W'(CORR_GRAM_PASSES - 1);
  localparam logic [CORR_PASS_W-1:0] PEAK_PASS = CORR_PASS_W'(CORR_PASSES);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_RUN,
    ST_WAIT,
    ST_READ,
    ST_SCALE,
    ST_FLUSH,
    ST_ABORT
  } state_e;

  // upper triangle of the 4 x 4 tile grid, row by row
  function automatic logic [1:0] tile_row(logic [CORR_PASS_W-1:0] pass);
    case (pass)
      4'd0, 4'd1, 4'd2, 4'd3: return 2'd0;
      4'd4, 4'd5, 4'd6: return 2'd1;
      4'd7, 4'd8: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [1:0] tile_col(logic [CORR_PASS_W-1:0] pass);
    case (pass)
      4'd0: return 2'd0;
      4'd1, 4'd4: return 2'd1;
      4'd2, 4'd5, 4'd7: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [GRAM_ADDR_W-1:0] triangle(logic [COEFF_W-1:0] index);
    return (GRAM_ADDR_W'(index) * (GRAM_ADDR_W'(index) + GRAM_ADDR_W'(1))) >> 1;
  endfunction

  state_e state_r;
  logic [CORR_PASS_W-1:0] pass_r;
  logic [CORR_PASS_W-1:0] first_pass_r;
  logic rhs_r;
  cap_mem_e rhs_mem_r;
  logic [3:0] log2_n_r;
  branch_cfg_t [MAX_BRANCHES-1:0] branch_cfg_r;
  coeff_map_t [COEFFS-1:0] coeff_map_r;
  logic [COEFFS-1:0] enabled;
  logic scale_valid_r;

  logic accept;
  logic rhs_pass;
  logic peak_pass;
  logic diagonal_tile;
  logic [1:0] row_tile;
  logic [1:0] col_tile;
  logic [COUNT_W-1:0] samples;
  logic [CAP_ADDR_W:0] words;
  logic reader_start;
  logic scale_start;
  logic scale_done;
  logic basis_valid;
  logic basis_last;
  logic reader_ready;
  logic reader_idle;
  logic take;
  iq_t reader_x;
  adapt_iq_t reader_r;
  logic [COUNT_W-1:0] taken_r;
  logic [2:0] read_row_r;
  logic [2:0] read_col_r;
  logic read_last;
  logic [DRAIN_W-1:0] drain_r;
  logic more_passes;
  logic [CORR_PASS_W-1:0] next_pass;
  logic tile_accumulate;
  logic tile_last_done;
  logic signed [ACCUMULATOR_W-1:0] read_re;
  logic signed [ACCUMULATOR_W-1:0] read_im;
  logic [READ_LATENCY-1:0] read_valid_r;

  assign accept = i_start && state_r == ST_IDLE;
  assign rhs_pass = pass_r == RHS_PASS;
  assign peak_pass = pass_r == PEAK_PASS;
  assign row_tile = tile_row(pass_r);
  assign col_tile = tile_col(pass_r);
  assign diagonal_tile = row_tile == col_tile;
  assign samples = COUNT_W'(1) << log2_n_r;
  assign words = (CAP_ADDR_W + 1)'(samples >> LOG2_WORD_SAMPLES);

  // configuration, held for the whole run
  always_ff @(posedge i_clk) begin
    if (accept) begin
      rhs_r <= i_rhs;
      rhs_mem_r <= i_rhs_mem;
      log2_n_r <= i_log2_n;
      first_pass_r <= i_gram ? '0 : RHS_PASS;
      branch_cfg_r <= i_branch_cfg;
      coeff_map_r <= i_coeff_map;
    end
  end

  always_comb begin
    for (int coeff = 0; coeff < COEFFS; coeff++) begin
      enabled[coeff] = coeff_map_r[coeff].enable && 32'(coeff_map_r[coeff].branch) < MAX_BRANCHES;
    end
  end

  // pass sequence
  assign read_last = read_col_r == (rhs_pass ? 3'(RHS_COLS - 1) : 3'(TILE - 1)) &&
      read_row_r == (diagonal_tile && !rhs_pass ? read_col_r : 3'(TILE - 1));
  assign more_passes = pass_r < LAST_GRAM_PASS || (pass_r == LAST_GRAM_PASS && rhs_r);
  assign next_pass = pass_r == LAST_GRAM_PASS ? RHS_PASS : pass_r + CORR_PASS_W'(1);
  // A Gram run, or a run with no exponents yet, opens with a peak pass.
  // The reader is cleared on the clock after a pass starts, and words left
  // over from an abort must not be taken before that.
  assign take = state_r == ST_RUN && !reader_start && reader_ready && taken_r != samples;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      pass_r <= '0;
      taken_r <= '0;
      read_row_r <= '0;
      read_col_r <= '0;
      drain_r <= '0;
      reader_start <= 1'b0;
      scale_start <= 1'b0;
      o_done <= 1'b0;
    end else begin
      scale_start <= 1'b0;
      reader_start <= 1'b0;
      o_done <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (accept) begin
            if (i_gram || i_rhs) begin
              state_r <= ST_RUN;
              pass_r <= i_gram || !scale_valid_r ? PEAK_PASS : RHS_PASS;
              taken_r <= '0;
              reader_start <= 1'b1;
            end else begin
              o_done <= 1'b1;
            end
          end
        end
        ST_RUN: begin
          if (take) begin
            taken_r <= taken_r + COUNT_W'(1);
            if (taken_r == samples - COUNT_W'(1)) begin
              state_r <= ST_WAIT;
            end
          end
        end
        ST_WAIT: begin
          if (peak_pass) begin
            if (basis_valid && basis_last) begin
              state_r <= ST_SCALE;
              scale_start <= 1'b1;
            end
          end else if (tile_last_done) begin
            state_r <= ST_READ;
            read_row_r <= '0;
            read_col_r <= '0;
          end
        end
        ST_READ: begin
          if (read_last) begin
            if (more_passes) begin
              state_r <= ST_RUN;
              pass_r <= next_pass;
              taken_r <= '0;
              reader_start <= 1'b1;
            end else begin
              state_r <= ST_FLUSH;
            end
          end else if (read_row_r == (diagonal_tile && !rhs_pass ? read_col_r : 3'(TILE - 1))) begin
            read_row_r <= '0;
            read_col_r <= read_col_r + 3'd1;
          end else begin
            read_row_r <= read_row_r + 3'd1;
          end
        end
        ST_SCALE: begin
          if (scale_done) begin
            state_r <= ST_RUN;
            pass_r <= first_pass_r;
            taken_r <= '0;
            reader_start <= 1'b1;
          end
        end
        ST_FLUSH: begin
          if (read_valid_r == '0 && !o_gram_we) begin
            state_r <= ST_IDLE;
            o_done  <= 1'b1;
          end
        end
        default: begin
          if (reader_idle) begin
            if (drain_r == DRAIN_W'(DRAIN_CLOCKS)) begin
              state_r <= ST_IDLE;
            end else begin
              drain_r <= drain_r + DRAIN_W'(1);
            end
          end
        end
      endcase
      if (i_abort && state_r != ST_IDLE && state_r != ST_ABORT) begin
        state_r <= ST_ABORT;
        drain_r <= '0;
        reader_start <= 1'b0;
        scale_start <= 1'b0;
      end
    end
  end

  assign o_busy = state_r != ST_IDLE;
  assign o_pass_index = pass_r;

  // capture memory reader
  ozk_corr_reader u_reader (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (reader_start),
      .i_abort  (i_abort),
      .i_rhs    (rhs_pass),
      .i_rhs_mem(rhs_mem_r),
      .i_words  (words),
      .o_req    (o_cap_req),
      .i_rsp    (i_cap_rsp),
      .i_take   (take),
      .o_ready  (reader_ready),
      .o_x      (reader_x),
      .o_r      (reader_r),
      .o_idle   (reader_idle)
  );

  // basis columns
  logic basis_first;
  iq_t [COEFFS-1:0] column;
  adapt_iq_t basis_r;
  logic saturated;
  mag_t peak;

  ozk_corr_basis u_basis (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_branch_cfg(branch_cfg_r),
      .i_coeff_map (coeff_map_r),
      .i_col_shift (o_col_shift),
      .i_valid     (take),
      .i_first     (taken_r == '0),
      .i_last      (taken_r == samples - COUNT_W'(1)),
      .i_x         (reader_x),
      .i_r         (reader_r),
      .o_valid     (basis_valid),
      .o_first     (basis_first),
      .o_last      (basis_last),
      .o_column    (column),
      .o_r         (basis_r),
      .o_saturated (saturated),
      .o_peak      (peak)
  );

  // column exponents from the peak, held for later runs
  ozk_corr_scale u_scale (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (scale_start),
      .i_peak     (peak),
      .i_coeff_map(coeff_map_r),
      .o_done     (scale_done),
      .o_col_shift(o_col_shift)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_valid_r <= 1'b0;
    end else if (scale_done) begin
      scale_valid_r <= 1'b1;
    end
  end

  // every pass rebuilds the same columns, so only the first one is counted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sat_count <= '0;
    end else if (accept) begin
      o_sat_count <= '0;
    end else if (saturated && pass_r == first_pass_r && o_sat_count != '1) begin
      o_sat_count <= o_sat_count + CORR_SAT_COUNT_W'(1);
    end
  end

  // MAC tile

  ozk_corr_tile #(
      .ACCUMULATOR_W(ACCUMULATOR_W)
  ) u_tile (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rhs       (rhs_pass),
      .i_tile_row  (row_tile),
      .i_tile_col  (col_tile),
      .i_valid     (basis_valid && !peak_pass),
      .i_first     (basis_first),
      .i_last      (basis_last),
      .i_column    (column),
      .i_r         (basis_r),
      .o_accumulate(tile_accumulate),
      .o_last_done (tile_last_done),
      .i_read_row  (read_row_r),
      .i_read_col  (read_col_r),
      .o_read_re   (read_re),
      .o_read_im   (read_im)
  );

  // readout entries
  // A disabled coefficient has a zero column. Its diagonal entry is written
  // as N, the value of a full-scale constant column, so the solver gets a
  // pivot of the usual size and theta comes out zero for it.
  logic [COEFF_W-1:0] entry_row;
  logic [COEFF_W-1:0] entry_col;
  logic [GRAM_ADDR_W-1:0] entry_addr;
  logic entry_forced;
  logic [READ_LATENCY-1:0] read_forced_r;
  logic [1:0] read_rhs_r;
  logic [GRAM_ADDR_W-1:0] read_addr_r[READ_LATENCY];

  assign entry_row = rhs_pass ? COEFF_W'(TILE) * COEFF_W'(read_col_r) + COEFF_W'(read_row_r) :
      COEFF_W'(TILE) * COEFF_W'(row_tile) + COEFF_W'(read_row_r);
  assign entry_col = COEFF_W'(TILE) * COEFF_W'(col_tile) + COEFF_W'(read_col_r);
  assign entry_addr = rhs_pass ? GRAM_ADDR_W'(GRAM_TRIANGLE) + GRAM_ADDR_W'(entry_row) :
      GRAM_ADDR_W'(entry_row) + triangle(
      entry_col
  );
  assign entry_forced = !rhs_pass && entry_row == entry_col && !enabled[entry_row];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
    end else begin
      read_valid_r <= {read_valid_r[READ_LATENCY-2:0], state_r == ST_READ && !i_abort};
    end
  end

  always_ff @(posedge i_clk) begin
    read_forced_r <= {read_forced_r[READ_LATENCY-2:0], entry_forced};
    read_rhs_r <= {read_rhs_r[0], rhs_pass};
    read_addr_r[0] <= entry_addr;
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      read_addr_r[stage] <= read_addr_r[stage-1];
    end
  end

  // FP32 conversion with the column scaling left in
  logic signed [FP_EXP_W-1:0] scale;
  logic convert_valid;
  logic convert_valid_im;
  fp32_t convert_re;
  fp32_t convert_im;

  assign scale = read_rhs_r[1] ? -FP_EXP_W'(RHS_FRAC) : -FP_EXP_W'(GRAM_FRAC);

  ozk_fp_from_fixed #(
      .WIDTH(ACCUMULATOR_W),
      .FRAC (0)
  ) u_convert_re (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_r[1]),
      .i_data (read_re),
      .i_scale(scale),
      .o_valid(convert_valid),
      .o_data (convert_re)
  );

  ozk_fp_from_fixed #(
      .WIDTH(ACCUMULATOR_W),
      .FRAC (0)
  ) u_convert_im (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_r[1]),
      .i_data (read_im),
      .i_scale(scale),
      .o_valid(convert_valid_im),
      .o_data (convert_im)
  );

  // Gram store write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gram_we <= 1'b0;
    end else begin
      o_gram_we <= convert_valid && read_valid_r[READ_LATENCY-1] && state_r != ST_ABORT;
    end
  end

  always_ff @(posedge i_clk) begin
    o_gram_addr <= read_addr_r[READ_LATENCY-1];
    if (read_forced_r[READ_LATENCY-1]) begin
      o_gram_wdata.re <= {1'b0, FP_EXP_W'(FP_BIAS) + FP_EXP_W'(log2_n_r), FP_FRAC_W'(0)};
      o_gram_wdata.im <= FP_ZERO;
    end else begin
      o_gram_wdata.re <= convert_re;
      o_gram_wdata.im <= convert_im;
    end
  end

`ifndef SYNTHESIS
  // samples accumulated in the pass that just ended
  logic [COUNT_W-1:0] accumulated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ST_READ || state_r == ST_IDLE) begin
      accumulated_r <= '0;
    end else if (tile_accumulate) begin
      accumulated_r <= accumulated_r + COUNT_W'(1);
    end
  end

  a_one_accumulate_per_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tile_last_done && state_r == ST_WAIT |-> accumulated_r == samples);

  a_no_accumulate_in_readout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_READ |-> !tile_accumulate && !basis_valid);

  a_write_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gram_we |-> !tile_accumulate);

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gram_we |-> o_gram_addr < GRAM_ADDR_W'(GRAM_DEPTH));

  a_converters_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) convert_valid == convert_valid_im);

  a_log2_n_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_log2_n >= 4'(MIN_LOG2_N) && i_log2_n <= 4'(MAX_LOG2_N));

  a_scale_in_peak_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scale_done |-> state_r == ST_SCALE || state_r == ST_ABORT);

  a_no_accumulate_in_peak_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peak_pass |-> !tile_accumulate);

  a_rhs_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_rhs |-> i_rhs_mem == CAP_MEM_PLAY0 || i_rhs_mem == CAP_MEM_PLAY1);
`endif

endmodule
