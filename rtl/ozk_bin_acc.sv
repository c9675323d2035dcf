module ozk_bin_acc
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_clear,
    input  logic i_track,
    input  mag_t i_amp_threshold,
    output logic o_accept,
    output logic o_empty,

    input logic      i_valid,
    input iq_t       i_ref,
    input adapt_iq_t i_play,

    input  logic                  i_rd,
    input  logic     [NODE_W-1:0] i_rd_node,
    output logic                  o_rd_valid,
    output bin_acc_t              o_rd_data
);

  localparam int TERM_W = 35;
  localparam int SPLIT = 17;
  localparam int HIGH_W = TERM_W - SPLIT;
  localparam int FRACTION_W = LUT_FRAC_W;
  localparam int WEIGHTED_W = TERM_W + FRACTION_W + 1;
  localparam int TERMS = 3;
  localparam int BANKS = 2;
  localparam int BANK_DEPTH = LUT_NODES / BANKS;
  localparam int BANK_ADDR_W = NODE_W - 1;
  localparam int LAST_NODE = LUT_NODES - 1;
  localparam int MAG_STAGE = 1 + CORDIC_LATENCY;
  localparam int WEIGHT_STAGE = MAG_STAGE + 1;
  localparam int READ_STAGE = WEIGHT_STAGE + 3;
  localparam int ADD_STAGE = READ_STAGE + 2;
  localparam int WRITE_STAGE = ADD_STAGE + 1;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [WEIGHTED_W-1:0] weighted_t;
  typedef logic signed [BIN_ACC_W-1:0] sum_t;

  typedef struct packed {
    logic valid;
    logic [BANK_ADDR_W-1:0] addr;
    weighted_t [TERMS-1:0] delta;
  } bank_op_t;

  // stage k holds the sample taken k clocks ago
  logic [WRITE_STAGE:1] valid_r;
  logic phase_r;
  logic clearing_r;
  logic [BANK_ADDR_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      phase_r <= 1'b0;
      clearing_r <= 1'b0;
      clear_addr_r <= '0;
    end else begin
      valid_r <= {valid_r[WRITE_STAGE-1:1], i_valid};
      phase_r <= !phase_r;
      if (i_clear) begin
        clearing_r   <= 1'b1;
        clear_addr_r <= '0;
      end else if (clearing_r) begin
        clear_addr_r <= clear_addr_r + 1'b1;
        if (clear_addr_r == BANK_ADDR_W'(BANK_DEPTH - 1)) begin
          clearing_r <= 1'b0;
        end
      end
    end
  end

  // Samples enter on one clock phase only, so every bank read falls on the
  // opposite phase to every bank write and the one-port RAMs never collide.
  assign o_accept = !clearing_r && !i_clear && !phase_r;
  assign o_empty  = valid_r == '0;

  // input register
  iq_t ref_r;
  adapt_iq_t play_r;

  always_ff @(posedge i_clk) begin
    ref_r  <= i_ref;
    play_r <= i_play;
  end

  // magnitude
  mag_t mag;

  ozk_cordic_mag u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sample(ref_r),
      .o_mag   (mag)
  );

  // products u conj(yd) and |yd|^2
  logic signed [SAMPLE_W+ADAPT_W-1:0] ii_r, qq_r, qi_r, iq_r;
  logic signed [2*SAMPLE_W-1:0] square_i_r, square_q_r;
  term_t [TERMS-1:0] term_r[MAG_STAGE:3];

  always_ff @(posedge i_clk) begin
    ii_r <= play_r.i * ref_r.i;
    qq_r <= play_r.q * ref_r.q;
    qi_r <= play_r.q * ref_r.i;
    iq_r <= play_r.i * ref_r.q;
    square_i_r <= ref_r.i * ref_r.i;
    square_q_r <= ref_r.q * ref_r.q;
  end

  always_ff @(posedge i_clk) begin
    term_r[3][0] <= TERM_W'(ii_r) + TERM_W'(qq_r);
    term_r[3][1] <= TERM_W'(qi_r) - TERM_W'(iq_r);
    term_r[3][2] <= TERM_W'(square_i_r) + TERM_W'(square_q_r);
    for (int stage = 4; stage <= MAG_STAGE; stage++) begin
      term_r[stage] <= term_r[stage-1];
    end
  end

  // node and fraction as the actuator takes them
  logic [MAG_W-LUT_FRAC_W-1:0] index;
  logic [NODE_W-1:0] node_r[WEIGHT_STAGE:READ_STAGE-1];
  logic [FRACTION_W-1:0] fraction_r;
  logic keep_r[WEIGHT_STAGE:READ_STAGE-1];
  term_t [TERMS-1:0] weight_term_r[WEIGHT_STAGE:READ_STAGE-1];

  assign index = mag[MAG_W-1:LUT_FRAC_W];

  always_ff @(posedge i_clk) begin
    if (index >= (MAG_W - LUT_FRAC_W)'(LAST_NODE)) begin
      node_r[WEIGHT_STAGE] <= NODE_W'(LAST_NODE);
      fraction_r <= '0;
    end else begin
      node_r[WEIGHT_STAGE] <= index[NODE_W-1:0];
      fraction_r <= mag[LUT_FRAC_W-1:0];
    end
    keep_r[WEIGHT_STAGE] <= valid_r[MAG_STAGE] && !(i_track && mag < i_amp_threshold);
    weight_term_r[WEIGHT_STAGE] <= term_r[MAG_STAGE];

    for (int stage = WEIGHT_STAGE + 1; stage < READ_STAGE; stage++) begin
      node_r[stage] <= node_r[stage-1];
      keep_r[stage] <= keep_r[stage-1];
      weight_term_r[stage] <= weight_term_r[stage-1];
    end
    if (!i_rst_n) begin
      for (int stage = WEIGHT_STAGE; stage < READ_STAGE; stage++) keep_r[stage] <= 1'b0;
    end
  end

  // f * term, split so that each multiply stays within 18 bits
  logic signed [HIGH_W+FRACTION_W:0] high_product_r[TERMS];
  logic [SPLIT+FRACTION_W-1:0] low_product_r[TERMS];
  weighted_t upper_r[TERMS];

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TERMS; t++) begin
      high_product_r[t] <= $signed(
          {1'b0, fraction_r}
      ) * $signed(
          weight_term_r[WEIGHT_STAGE][t][TERM_W-1:SPLIT]
      );
      low_product_r[t] <= fraction_r * weight_term_r[WEIGHT_STAGE][t][SPLIT-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TERMS; t++) begin
      upper_r[t] <= {
        high_product_r[t] + (HIGH_W + FRACTION_W + 1)'(low_product_r[t] >> SPLIT),
        low_product_r[t][SPLIT-1:0]
      };
    end
  end

  // lower node takes (512 - f) * term, upper node f * term
  bank_op_t op_r[BANKS][READ_STAGE:WRITE_STAGE];
  logic [BANK_ADDR_W-1:0] lower_addr;
  logic [BANK_ADDR_W-1:0] upper_addr;
  weighted_t [TERMS-1:0] lower_delta;
  logic lower_bank;
  logic upper_valid;

  assign lower_addr  = node_r[READ_STAGE-1][NODE_W-1:1];
  assign upper_addr  = lower_addr + BANK_ADDR_W'(node_r[READ_STAGE-1][0]);
  assign lower_bank  = node_r[READ_STAGE-1][0];
  assign upper_valid = keep_r[READ_STAGE-1] && node_r[READ_STAGE-1] != NODE_W'(LAST_NODE);

  always_comb begin
    for (int t = 0; t < TERMS; t++) begin
      lower_delta[t] = (WEIGHTED_W'(weight_term_r[READ_STAGE-1][t]) <<< FRACTION_W) - upper_r[t];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (lower_bank == 1'(b)) begin
        op_r[b][READ_STAGE] <= '{
            valid: keep_r[READ_STAGE-1],
            addr: lower_addr,
            delta: lower_delta
        };
      end else begin
        op_r[b][READ_STAGE] <= '{
            valid: upper_valid,
            addr: upper_addr,
            delta: {upper_r[2], upper_r[1], upper_r[0]}
        };
      end
      for (int stage = READ_STAGE + 1; stage <= WRITE_STAGE; stage++) begin
        op_r[b][stage] <= op_r[b][stage-1];
      end
      if (!i_rst_n) begin
        for (int stage = READ_STAGE; stage <= WRITE_STAGE; stage++) op_r[b][stage].valid <= 1'b0;
      end
    end
  end

  // read, add and write back per bank
  // A sample can read a node before the previous sample has written it back,
  // so the last sum is forwarded when both hit the same address.
  logic rd_bank_r;
  logic [1:0] rd_pending_r;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic enable;
    logic write;
    logic [BANK_ADDR_W-1:0] addr;
    bin_acc_t wdata;
    bin_acc_t rdata;
    bin_acc_t rdata_r;
    bin_acc_t sum_r;
    logic forward_r;
    logic last_valid_r;
    logic [BANK_ADDR_W-1:0] last_addr_r;
    bin_acc_t base;

    always_comb begin
      enable = 1'b0;
      write  = 1'b0;
      addr   = op_r[b][READ_STAGE].addr;
      wdata  = sum_r;
      if (clearing_r) begin
        enable = 1'b1;
        write  = 1'b1;
        addr   = clear_addr_r;
        wdata  = '0;
      end else if (op_r[b][WRITE_STAGE].valid) begin
        enable = 1'b1;
        write  = 1'b1;
        addr   = op_r[b][WRITE_STAGE].addr;
      end else if (op_r[b][READ_STAGE].valid) begin
        enable = 1'b1;
      end else if (i_rd && i_rd_node[0] == 1'(b)) begin
        enable = 1'b1;
        addr   = i_rd_node[NODE_W-1:1];
      end
    end

    ozk_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(bin_acc_t))
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (enable),
        .i_we   (write),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    always_ff @(posedge i_clk) begin
      rdata_r <= rdata;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || clearing_r) begin
        last_valid_r <= 1'b0;
        forward_r <= 1'b0;
      end else begin
        forward_r <= last_valid_r && last_addr_r == op_r[b][READ_STAGE+1].addr;
        if (op_r[b][ADD_STAGE].valid) begin
          last_valid_r <= 1'b1;
          last_addr_r  <= op_r[b][ADD_STAGE].addr;
        end
      end
    end

    assign base = forward_r ? sum_r : rdata_r;

    always_ff @(posedge i_clk) begin
      if (op_r[b][ADD_STAGE].valid) begin
        sum_r.re <= base.re + sum_t'(op_r[b][ADD_STAGE].delta[0]);
        sum_r.im <= base.im + sum_t'(op_r[b][ADD_STAGE].delta[1]);
        sum_r.power <= base.power + sum_t'(op_r[b][ADD_STAGE].delta[2]);
      end
    end

`ifndef SYNTHESIS
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(op_r[b][WRITE_STAGE].valid && op_r[b][READ_STAGE].valid));

    a_no_read_in_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> !clearing_r && o_empty);

    a_power_positive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        op_r[b][ADD_STAGE].valid |-> op_r[b][ADD_STAGE].delta[2] >= 0);
`endif
  end

  // accumulator read for the node solver
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= '0;
    end else begin
      rd_pending_r <= {rd_pending_r[0], i_rd};
    end
    if (i_rd) begin
      rd_bank_r <= i_rd_node[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pending_r[0]) begin
      o_rd_data <= rd_bank_r ? g_bank[1].rdata : g_bank[0].rdata;
    end
  end

  assign o_rd_valid = rd_pending_r[1];

`ifndef SYNTHESIS
  a_input_on_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_accept);

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_empty);
`endif

endmodule
