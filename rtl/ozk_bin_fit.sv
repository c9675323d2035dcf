module ozk_bin_fit
  import ozk_pkg::*;
#(
    parameter int CHAINS = SMALL_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_abort,
    input solve_mode_e i_mode,
    input logic [CHAIN_W-1:0] i_chain,
    input cap_mem_e i_play_buffer,
    input logic [3:0] i_log2_n,
    input logic i_bank,
    input logic i_live_bank,
    input mag_t i_amp_threshold,
    input fp32_t i_mu,
    output logic o_busy,
    output logic o_done,
    output logic o_fail,
    output err_e o_err,
    output logic [CORR_SAT_COUNT_W-1:0] o_sat_count,

    output cap_req_t o_cap_req,
    input  cap_rsp_t i_cap_rsp,

    output logic o_lut_rd_req,
    output logic o_lut_rd_bank,
    output logic [NODE_W-1:0] o_lut_rd_node,
    input logic i_lut_rd_gnt,
    input lut_entry_t i_lut_rd_data,

    output lut_write_t o_lut_wr,

    input logic [CHAINS-1:0][1:0] i_slope_valid,
    output logic o_slope_en,
    output logic o_slope_we,
    output logic [CHAIN_W-1:0] o_slope_chain,
    output logic o_slope_bank,
    output logic [NODE_W-1:0] o_slope_node,
    output logic [BIN_SLOPE_W-1:0] o_slope_wdata,
    output logic o_slope_complete,
    input logic [BIN_SLOPE_W-1:0] i_slope_rdata
);

  localparam int LAST_NODE = LUT_NODES - 1;
  localparam int COUNT_W = CAP_INDEX_W + 1;
  localparam int SLOPE_PRODUCT_W = NODE_W + 1 + MAG_W;

  // segment limits, 0.25 to 4 in Q3.13, so the slope spans the same range
  localparam int SEGMENT_MIN = 2 ** (LUT_FRAC_BITS - 2);
  localparam int SEGMENT_MAX = 2 ** (LUT_W - 1) - 1;

  // slope 1 / segment in Q3.13, with one more quotient bit for rounding
  localparam int SLOPE_NUM_W = 2 * LUT_FRAC_BITS + 2;
  localparam logic [SLOPE_NUM_W-1:0] SLOPE_DIVIDEND = SLOPE_NUM_W'(1) << (2 * LUT_FRAC_BITS + 1);
  localparam int SLOPE_MAX = 2 ** (BIN_SLOPE_W - 1) - 1;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_ACCUMULATE,
    STATE_DRAIN,
    STATE_READ,
    STATE_LOAD,
    STATE_SOLVE,
    STATE_WRITE,
    STATE_SLOPE,
    STATE_INVERT_READ,
    STATE_INVERT_START,
    STATE_INVERT_WAIT,
    STATE_INVERT_WRITE,
    STATE_DONE,
    STATE_FAIL,
    STATE_ABORT
  } state_e;

  typedef struct packed {
    logic valid;
    logic [NODE_W-1:0] node;
  } node_ref_t;

  state_e state_r;
  logic track_r;
  logic [CHAIN_W-1:0] chain_r;
  logic bank_r;
  logic live_bank_r;
  mag_t amp_threshold_r;
  logic [COUNT_W-1:0] samples_r;
  logic [COUNT_W-1:0] taken_r;
  logic [NODE_W-1:0] node_r;
  err_e err_r;
  logic [CORR_SAT_COUNT_W-1:0] sat_count_r;
  logic signed [ADAPT_W-1:0] mu_r;

  lut_entry_t table_r[LUT_NODES];
  logic [LUT_NODES-1:0] filled_r;
  node_ref_t above_r[LUT_NODES];
  node_ref_t nearest_r;
  node_ref_t below_r;

  logic accepted;
  logic refused;
  logic live_slope_valid;
  logic take;
  logic abort;

  always_comb begin
    live_slope_valid = 1'b0;
    for (int c = 0; c < CHAINS; c++) begin
      if (i_chain == CHAIN_W'(c)) live_slope_valid = i_slope_valid[c][i_live_bank];
    end
  end

  assign accepted = i_start && state_r == STATE_IDLE;
  assign refused = accepted && i_mode == SOLVE_TRACK && !live_slope_valid;
  assign abort = i_abort && state_r != STATE_IDLE && state_r != STATE_FAIL
      && state_r != STATE_ABORT;

  // sample source
  logic fetch_valid;
  iq_t fetch_ref;
  adapt_iq_t fetch_play;
  logic fetch_idle;

  ozk_bin_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (accepted && !refused),
      .i_abort      (abort),
      .i_play_buffer(i_play_buffer),
      .i_log2_n     (i_log2_n),
      .o_cap_req    (o_cap_req),
      .i_cap_rsp    (i_cap_rsp),
      .i_take       (take),
      .o_valid      (fetch_valid),
      .o_ref        (fetch_ref),
      .o_play       (fetch_play),
      .o_idle       (fetch_idle)
  );

  // node sums
  logic acc_accept;
  logic acc_empty;
  logic acc_rd;
  logic acc_rd_valid;
  bin_acc_t acc_rd_data;

  assign take   = state_r == STATE_ACCUMULATE && fetch_valid && acc_accept;
  assign acc_rd = state_r == STATE_READ;

  ozk_bin_acc u_acc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (accepted && !refused),
      .i_track        (track_r),
      .i_amp_threshold(amp_threshold_r),
      .o_accept       (acc_accept),
      .o_empty        (acc_empty),
      .i_valid        (take),
      .i_ref          (fetch_ref),
      .i_play         (fetch_play),
      .i_rd           (acc_rd),
      .i_rd_node      (node_r),
      .o_rd_valid     (acc_rd_valid),
      .o_rd_data      (acc_rd_data)
  );

  // mu to Q2.16 once per job
  logic mu_valid;
  logic signed [ADAPT_W-1:0] mu_fixed;
  // verilator lint_off UNUSEDSIGNAL
  // a saturated mu is used at its clamped value
  logic mu_saturated;
  // verilator lint_on UNUSEDSIGNAL

  ozk_fp_to_fixed #(
      .WIDTH(ADAPT_W),
      .FRAC (ADAPT_W - 2)
  ) u_mu (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (accepted),
      .i_data     (i_mu),
      .o_valid    (mu_valid),
      .o_data     (mu_fixed),
      .o_saturated(mu_saturated)
  );

  always_ff @(posedge i_clk) begin
    if (mu_valid) begin
      mu_r <= mu_fixed;
    end
  end

  // live LUT read for tracking
  logic lut_rd_active_r;
  logic lut_rd_return_r;
  logic [NODE_W-1:0] lut_rd_node_r;
  logic [NODE_W-1:0] lut_rd_return_node_r;
  logic lut_rd_taken;

  assign lut_rd_taken = lut_rd_active_r && i_lut_rd_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lut_rd_active_r <= 1'b0;
      lut_rd_return_r <= 1'b0;
    end else begin
      lut_rd_return_r <= lut_rd_taken;
      if (accepted && !refused && i_mode == SOLVE_TRACK) begin
        lut_rd_active_r <= 1'b1;
        lut_rd_node_r   <= '0;
      end else if (abort) begin
        lut_rd_active_r <= 1'b0;
      end else if (lut_rd_taken) begin
        lut_rd_node_r <= lut_rd_node_r + 1'b1;
        if (lut_rd_node_r == NODE_W'(LAST_NODE)) begin
          lut_rd_active_r <= 1'b0;
        end
      end
    end
    if (lut_rd_taken) begin
      lut_rd_return_node_r <= lut_rd_node_r;
    end
  end

  assign o_lut_rd_req  = lut_rd_active_r;
  assign o_lut_rd_bank = live_bank_r;
  assign o_lut_rd_node = lut_rd_node_r;

  // slope table of the job's banks
  // The fit writes the table of its shadow bank, and tracking copies the live
  // bank's table into the shadow bank node by node, so the candidate carries
  // the table it was built with. Nothing is written once the job is aborted.
  logic solve_start;
  logic slope_wr_r;
  logic [NODE_W-1:0] slope_wr_node_r;
  logic [BIN_SLOPE_W-1:0] slope_wr_value_r;
  logic [BIN_SLOPE_W-1:0] slope_rounded;
  logic invert_busy;
  logic invert_done;

  always_comb begin
    o_slope_en = 1'b0;
    o_slope_we = 1'b0;
    o_slope_bank = bank_r;
    o_slope_node = node_r;
    o_slope_wdata = slope_wr_value_r;
    if (slope_wr_r && state_r != STATE_ABORT) begin
      o_slope_en   = 1'b1;
      o_slope_we   = 1'b1;
      o_slope_node = slope_wr_node_r;
    end else if (state_r == STATE_INVERT_READ) begin
      o_slope_en = 1'b1;
    end else if (state_r == STATE_INVERT_WRITE) begin
      o_slope_en = 1'b1;
      o_slope_we = 1'b1;
      o_slope_wdata = slope_rounded;
    end else if (state_r == STATE_READ && track_r) begin
      o_slope_en   = 1'b1;
      o_slope_bank = live_bank_r;
    end else if (solve_start && track_r) begin
      o_slope_en = 1'b1;
      o_slope_we = 1'b1;
      o_slope_wdata = i_slope_rdata;
    end
  end

  assign o_slope_chain = chain_r;
  assign o_slope_complete = state_r == STATE_DONE;

  // node solver
  logic solve_busy;
  logic solve_done;
  logic solve_filled;
  lut_entry_t solve_value;
  logic solve_saturated;

  assign solve_start = state_r == STATE_LOAD && acc_rd_valid;

  ozk_bin_node u_node (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (solve_start),
      .i_track    (track_r),
      .i_acc      (acc_rd_data),
      .i_slope    (i_slope_rdata),
      .i_mu       (mu_r),
      .i_live     (table_r[node_r]),
      .o_busy     (solve_busy),
      .o_done     (solve_done),
      .o_filled   (solve_filled),
      .o_value    (solve_value),
      .o_saturated(solve_saturated)
  );

  // job sequence
  logic [NODE_W-1:0] source;
  logic write_valid_r;
  logic [NODE_W-1:0] write_node_r;
  logic [NODE_W-1:0] source_r;
  logic lut_wr_valid_r;
  logic [NODE_W-1:0] lut_wr_node_r;
  lut_entry_t lut_wr_data_r;
  logic write_last;
  logic slope_last_r;
  logic output_active;
  logic [CORDIC_LATENCY-1:0] mag_valid_r;
  logic product_valid_r;

  assign write_last = node_r == NODE_W'(LAST_NODE);
  assign output_active = write_valid_r || lut_wr_valid_r || mag_valid_r != '0 || product_valid_r
      || slope_wr_r || invert_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      o_done  <= 1'b0;
      o_fail  <= 1'b0;
      err_r   <= ERR_NONE;
    end else begin
      o_done <= 1'b0;
      o_fail <= 1'b0;
      if (abort) begin
        state_r <= STATE_ABORT;
      end else begin
        case (state_r)
          STATE_IDLE: begin
            if (refused) begin
              state_r <= STATE_FAIL;
              err_r   <= ERR_NO_ALIGNMENT;
            end else if (accepted) begin
              state_r <= STATE_ACCUMULATE;
            end
          end
          STATE_ACCUMULATE: begin
            if (take && taken_r == samples_r - 1'b1) begin
              state_r <= STATE_DRAIN;
            end
          end
          STATE_DRAIN: begin
            if (acc_empty && fetch_idle && !lut_rd_active_r && !lut_rd_return_r) begin
              state_r <= STATE_READ;
            end
          end
          STATE_READ: state_r <= STATE_LOAD;
          STATE_LOAD: if (acc_rd_valid) state_r <= STATE_SOLVE;
          STATE_SOLVE: begin
            if (solve_done) begin
              if (node_r != '0) begin
                state_r <= STATE_READ;
              end else if (!nearest_r.valid && !solve_filled) begin
                state_r <= STATE_FAIL;
                err_r   <= ERR_PIVOT;
              end else begin
                state_r <= STATE_WRITE;
              end
            end
          end
          STATE_WRITE: begin
            if (write_last) begin
              state_r <= STATE_SLOPE;
            end
          end
          STATE_SLOPE: begin
            if (track_r && !write_valid_r && !lut_wr_valid_r) begin
              state_r <= STATE_DONE;
            end else if (!track_r && slope_last_r) begin
              state_r <= STATE_INVERT_READ;
            end
          end
          STATE_INVERT_READ: state_r <= STATE_INVERT_START;
          STATE_INVERT_START: state_r <= STATE_INVERT_WAIT;
          STATE_INVERT_WAIT: if (invert_done) state_r <= STATE_INVERT_WRITE;
          STATE_INVERT_WRITE: begin
            state_r <= write_last ? STATE_DONE : STATE_INVERT_READ;
          end
          STATE_DONE: begin
            state_r <= STATE_IDLE;
            o_done  <= 1'b1;
          end
          STATE_FAIL: begin
            state_r <= STATE_IDLE;
            o_fail  <= 1'b1;
          end
          default: begin
            if (fetch_idle && acc_empty && !solve_busy && !output_active) begin
              state_r <= STATE_IDLE;
            end
          end
        endcase
      end
    end
  end

  assign o_busy = state_r != STATE_IDLE;
  assign o_err = err_r;
  assign o_sat_count = sat_count_r;

  // saturation count, visible to software
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_count_r <= '0;
    end else if (accepted) begin
      sat_count_r <= '0;
    end else if (state_r == STATE_SOLVE && solve_done && solve_filled && solve_saturated) begin
      sat_count_r <= sat_count_r + 1'b1;
    end
  end

  // job parameters and counters
  always_ff @(posedge i_clk) begin
    if (accepted) begin
      track_r <= i_mode == SOLVE_TRACK;
      chain_r <= i_chain;
      bank_r <= i_bank;
      live_bank_r <= i_live_bank;
      amp_threshold_r <= i_amp_threshold;
      samples_r <= COUNT_W'(1) << i_log2_n;
      taken_r <= '0;
      node_r <= NODE_W'(LAST_NODE);
      nearest_r <= '0;
    end else begin
      if (take) begin
        taken_r <= taken_r + 1'b1;
      end
      if (state_r == STATE_SOLVE && solve_done) begin
        if (node_r != '0) begin
          node_r <= node_r - 1'b1;
        end
        above_r[node_r]  <= nearest_r;
        filled_r[node_r] <= solve_filled;
        if (solve_filled) begin
          nearest_r <= '{valid: 1'b1, node: node_r};
        end
      end
      if (state_r == STATE_WRITE || state_r == STATE_INVERT_WRITE) begin
        node_r <= node_r + 1'b1;
      end
    end
  end

  // node table
  always_ff @(posedge i_clk) begin
    if (lut_rd_return_r) begin
      table_r[lut_rd_return_node_r] <= i_lut_rd_data;
    end else if (state_r == STATE_SOLVE && solve_done && (solve_filled || track_r)) begin
      table_r[node_r] <= solve_value;
    end
  end

  // write out with neighbour fill, the lower node on a tie

  always_comb begin
    source = node_r;
    if (!track_r && !filled_r[node_r]) begin
      if (below_r.valid && (!above_r[node_r].valid
          || node_r - below_r.node <= above_r[node_r].node - node_r)) begin
        source = below_r.node;
      end else begin
        source = above_r[node_r].node;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r  <= 1'b0;
      lut_wr_valid_r <= 1'b0;
    end else begin
      write_valid_r  <= state_r == STATE_WRITE;
      lut_wr_valid_r <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accepted) begin
      below_r <= '0;
    end else if (state_r == STATE_WRITE && filled_r[node_r]) begin
      below_r <= '{valid: 1'b1, node: node_r};
    end
    write_node_r <= node_r;
    source_r <= source;
    lut_wr_node_r <= write_node_r;
    lut_wr_data_r <= table_r[source_r];
  end

  assign o_lut_wr = '{
          valid: lut_wr_valid_r,
          bank: bank_r,
          branch: '0,
          node: lut_wr_node_r,
          data: lut_wr_data_r
      };

  // segment (i + 1)|G(i + 1)| - i|G(i)|, the rise of |u*| over one node
  iq_t gain_sample;
  mag_t gain_mag;
  logic [NODE_W-1:0] mag_node_r[CORDIC_LATENCY];
  logic [NODE_W-1:0] product_node_r;
  logic [SLOPE_PRODUCT_W-1:0] product_r;
  logic [SLOPE_PRODUCT_W-1:0] previous_r;
  logic signed [SLOPE_PRODUCT_W:0] difference;

  assign gain_sample = '{i: lut_wr_data_r.i, q: lut_wr_data_r.q};

  ozk_cordic_mag u_gain_mag (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sample(gain_sample),
      .o_mag   (gain_mag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_valid_r <= '0;
      product_valid_r <= 1'b0;
    end else begin
      mag_valid_r <= {mag_valid_r[CORDIC_LATENCY-2:0], lut_wr_valid_r && !track_r};
      product_valid_r <= mag_valid_r[CORDIC_LATENCY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    mag_node_r[0] <= lut_wr_node_r;
    for (int stage = 1; stage < CORDIC_LATENCY; stage++) begin
      mag_node_r[stage] <= mag_node_r[stage-1];
    end
    if (mag_valid_r[CORDIC_LATENCY-1]) begin
      product_r <= SLOPE_PRODUCT_W'(mag_node_r[CORDIC_LATENCY-1]) * SLOPE_PRODUCT_W'(gain_mag);
      product_node_r <= mag_node_r[CORDIC_LATENCY-1];
    end
    if (product_valid_r) begin
      previous_r <= product_r;
    end
  end

  assign difference = $signed({1'b0, product_r}) - $signed({1'b0, previous_r});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slope_wr_r   <= 1'b0;
      slope_last_r <= 1'b0;
    end else begin
      slope_last_r <= slope_wr_r && slope_wr_node_r == NODE_W'(LAST_NODE);
      if (product_valid_r && product_node_r != '0) begin
        slope_wr_r <= 1'b1;
        slope_wr_node_r <= product_node_r - 1'b1;
        if (difference < (SLOPE_PRODUCT_W + 1)'(SEGMENT_MIN)) begin
          slope_wr_value_r <= BIN_SLOPE_W'(SEGMENT_MIN);
        end else if (difference > (SLOPE_PRODUCT_W + 1)'(SEGMENT_MAX)) begin
          slope_wr_value_r <= BIN_SLOPE_W'(SEGMENT_MAX);
        end else begin
          slope_wr_value_r <= BIN_SLOPE_W'(difference);
        end
      end else if (slope_wr_r && slope_wr_node_r == NODE_W'(LAST_NODE - 1)) begin
        // node 63 has no upper neighbour and repeats the last segment
        slope_wr_node_r <= NODE_W'(LAST_NODE);
      end else begin
        slope_wr_r <= 1'b0;
      end
    end
  end

  // slope 1 / segment, node by node in place
  // The segments are written first and inverted in a second pass, because the
  // divider takes one node at a time while the LUT stream runs one per clock.
  logic [SLOPE_NUM_W-1:0] invert_quotient;
  logic [SLOPE_NUM_W-1:0] invert_rounded;

  // verilator lint_off UNUSEDSIGNAL
  // the segment is never below 2048, so no zero divisor reaches it
  logic [BIN_SLOPE_W-1:0] invert_remainder;
  logic invert_by_zero;
  // verilator lint_on UNUSEDSIGNAL

  ozk_seq_div #(
      .NUM_W(SLOPE_NUM_W),
      .DEN_W(BIN_SLOPE_W)
  ) u_invert (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (state_r == STATE_INVERT_START),
      .i_dividend   (SLOPE_DIVIDEND),
      .i_divisor    (i_slope_rdata),
      .o_busy       (invert_busy),
      .o_done       (invert_done),
      .o_quotient   (invert_quotient),
      .o_remainder  (invert_remainder),
      .o_div_by_zero(invert_by_zero)
  );

  assign invert_rounded = (invert_quotient + 1'b1) >> 1;

  always_comb begin
    slope_rounded = BIN_SLOPE_W'(invert_rounded);
    if (invert_rounded > SLOPE_NUM_W'(SLOPE_MAX)) begin
      slope_rounded = BIN_SLOPE_W'(SLOPE_MAX);
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == STATE_IDLE);

  a_chain_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> 32'(i_chain) < CHAINS);

  a_done_or_fail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_fail));

  a_writes_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lut_wr.valid |-> o_busy);

  a_slope_write_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slope_we |-> o_slope_bank == bank_r);

  a_slope_live_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slope_en && o_slope_bank != bank_r |-> track_r && !o_slope_we);

  a_lut_read_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lut_rd_req |-> track_r && o_busy);

  a_take_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> taken_r < samples_r);

  a_segment_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_INVERT_START |-> i_slope_rdata >= BIN_SLOPE_W'(SEGMENT_MIN));

  a_fill_has_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_WRITE && !track_r |-> filled_r[source]);
`endif

endmodule
