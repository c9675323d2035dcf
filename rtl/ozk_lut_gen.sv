module ozk_lut_gen
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
#(
    parameter int BRANCHES = MACRO_BRANCHES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_start,
    input  logic                    i_bank,
    input  coeff_map_t [COEFFS-1:0] i_coeff_map,
    output logic                    o_busy,
    output logic                    o_done,
    output logic       [      15:0] o_sat_count,

    output logic                 o_theta_rd_req,
    output logic   [COEFF_W-1:0] o_theta_rd_index,
    input  logic                 i_theta_rd_gnt,
    input  logic                 i_theta_rd_valid,
    input  cfp32_t               i_theta_rd_data,

    output lut_write_t o_lut_wr
);

  // Nodes are evaluated in groups of 16 that circulate through the Horner
  // loop, so each node's next step enters exactly when its last one leaves.
  localparam int GROUP_NODES = 16;
  localparam int GROUPS = LUT_NODES / GROUP_NODES;
  localparam int SLOT_W = $clog2(GROUP_NODES);
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int POWERS = 2 ** POWER_W;
  localparam int MAX_OPS = COEFFS + POWERS;
  localparam int OP_W = $clog2(MAX_OPS + 1);
  localparam int LOOP_LATENCY = FP_MUL_LATENCY + FP_ADD_LATENCY;
  localparam int FEEDBACK_DELAY = GROUP_NODES - LOOP_LATENCY;
  localparam int ENTRY_STAGE = FP_FROM_FIXED_LATENCY;
  localparam int ADD_STAGE = ENTRY_STAGE + FP_MUL_LATENCY;
  localparam int EXIT_STAGE = ENTRY_STAGE + LOOP_LATENCY;
  localparam int WRITE_STAGE = EXIT_STAGE + FP_TO_FIXED_LATENCY;
  localparam int SQUARE_W = 2 * NODE_W + 1;
  localparam int ENTRIES = BRANCHES * LUT_NODES;
  localparam int ENTRY_W = $clog2(ENTRIES + 1);

  if (FEEDBACK_DELAY < 1) begin : g_loop_check
    $error("Horner loop is longer than a node group");
  end

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_POWER,
    ST_MATCH,
    ST_EVAL,
    ST_DRAIN,
    ST_DONE
  } state_e;

  // one Horner step: acc = acc * (r^2 or 1) + (theta[j] or 0)
  typedef struct packed {
    logic with_coeff;
    logic [COEFF_W-1:0] coeff;
    logic by_square;
  } op_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    op_t op;
    logic [BRANCH_W-1:0] branch;
    logic [NODE_W-1:0] node;
  } step_t;

  state_e state_r;
  logic bank_r;
  coeff_map_t [COEFFS-1:0] map_r;
  cfp32_t [COEFFS-1:0] theta_r;
  logic theta_wait_r;
  logic [COEFF_W-1:0] theta_index_r;
  logic [BRANCH_W-1:0] branch_r;
  logic [POWER_W-1:0] power_r;
  logic started_r;
  logic first_at_power_r;
  logic [COEFFS-1:0] match_r;
  op_t [MAX_OPS-1:0] ops_r;
  logic [OP_W-1:0] op_count_r;
  logic [OP_W-1:0] op_r;
  logic [GROUP_W-1:0] group_r;
  logic [SLOT_W-1:0] slot_r;
  logic [ENTRY_W-1:0] written_r;
  logic [15:0] sat_count_r;
  logic done_r;

  logic [COEFFS-1:0] power_match;
  logic [COEFF_W-1:0] next_coeff;
  logic append;
  op_t append_op;
  logic last_power;
  logic last_branch;
  logic issue;
  step_t issue_step;
  step_t [WRITE_STAGE-1:0] step_r;

  // Each stage tap reads only the fields used at that stage.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t at_entry;
  step_t at_add;
  step_t before_add;
  step_t at_exit;
  step_t at_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // coefficients of this branch at this power
  always_comb begin
    for (int j = 0; j < COEFFS; j++) begin
      power_match[j] = map_r[j].enable && map_r[j].branch == branch_r && map_r[j].power == power_r;
    end
  end

  always_comb begin
    next_coeff = '0;
    for (int j = COEFFS - 1; j >= 0; j--) begin
      if (match_r[j]) next_coeff = COEFF_W'(j);
    end
  end

  assign last_power  = power_r == '0;
  assign last_branch = branch_r == BRANCH_W'(BRANCHES - 1);

  // op list of the branch, highest power first
  always_comb begin
    append = 1'b0;
    append_op = '{with_coeff: 1'b0, coeff: '0, by_square: 1'b1};
    if (state_r == ST_POWER && power_match == '0 && (started_r || last_power)) begin
      append = 1'b1;
    end else if (state_r == ST_MATCH && match_r != '0) begin
      append = 1'b1;
      append_op = '{with_coeff: 1'b1, coeff: next_coeff, by_square: first_at_power_r};
    end
  end

  assign issue = state_r == ST_EVAL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      theta_wait_r <= 1'b0;
      theta_index_r <= '0;
      branch_r <= '0;
      power_r <= '0;
      started_r <= 1'b0;
      first_at_power_r <= 1'b0;
      op_count_r <= '0;
      op_r <= '0;
      group_r <= '0;
      slot_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_LOAD;
            theta_index_r <= '0;
            theta_wait_r <= 1'b0;
          end
        end

        ST_LOAD: begin
          if (o_theta_rd_req && i_theta_rd_gnt) begin
            theta_wait_r <= 1'b1;
          end else if (i_theta_rd_valid) begin
            theta_wait_r  <= 1'b0;
            theta_index_r <= theta_index_r + 1'b1;
            if (theta_index_r == COEFF_W'(COEFFS - 1)) begin
              state_r <= ST_POWER;
              branch_r <= '0;
              power_r <= POWER_W'(POWERS - 1);
              started_r <= 1'b0;
              op_count_r <= '0;
            end
          end
        end

        ST_POWER: begin
          if (power_match != '0) begin
            state_r <= ST_MATCH;
            match_r <= power_match;
            first_at_power_r <= 1'b1;
          end else begin
            if (append) started_r <= 1'b1;
            if (last_power) begin
              state_r <= ST_EVAL;
              op_r <= '0;
              group_r <= '0;
              slot_r <= '0;
            end else begin
              power_r <= power_r - 1'b1;
            end
          end
        end

        ST_MATCH: begin
          started_r <= 1'b1;
          first_at_power_r <= 1'b0;
          match_r[next_coeff] <= 1'b0;
          if ((match_r & (match_r - 1'b1)) == '0) begin
            if (last_power) begin
              state_r <= ST_EVAL;
              op_r <= '0;
              group_r <= '0;
              slot_r <= '0;
            end else begin
              state_r <= ST_POWER;
              power_r <= power_r - 1'b1;
            end
          end
        end

        // every op of the list over one group, then the next group
        ST_EVAL: begin
          slot_r <= slot_r + 1'b1;
          if (slot_r == SLOT_W'(GROUP_NODES - 1)) begin
            if (op_r + 1'b1 == op_count_r) begin
              op_r <= '0;
              group_r <= group_r + 1'b1;
              if (group_r == GROUP_W'(GROUPS - 1)) begin
                if (last_branch) begin
                  state_r <= ST_DRAIN;
                end else begin
                  state_r <= ST_POWER;
                  branch_r <= branch_r + 1'b1;
                  power_r <= POWER_W'(POWERS - 1);
                  started_r <= 1'b0;
                  op_count_r <= '0;
                end
              end
            end else begin
              op_r <= op_r + 1'b1;
            end
          end
        end

        ST_DRAIN: begin
          if (written_r == ENTRY_W'(ENTRIES)) state_r <= ST_DONE;
        end

        ST_DONE: state_r <= ST_IDLE;

        default: state_r <= ST_IDLE;
      endcase

      if (append) op_count_r <= op_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      bank_r <= i_bank;
      map_r  <= i_coeff_map;
    end
    if (state_r == ST_LOAD && i_theta_rd_valid) begin
      theta_r[theta_index_r] <= i_theta_rd_data;
    end
    if (append) begin
      ops_r[op_count_r] <= append_op;
    end
  end

  assign o_theta_rd_req = state_r == ST_LOAD && !theta_wait_r;
  assign o_theta_rd_index = theta_index_r;

  // step pipeline, only the valid bit is reset
  assign issue_step = '{
          valid: issue,
          first: op_r == '0,
          last: op_r + 1'b1 == op_count_r,
          op: ops_r[op_r],
          branch: branch_r,
          node: {group_r, slot_r}
      };

  logic [WRITE_STAGE-1:0] step_valid_r;

  always_ff @(posedge i_clk) begin
    step_r <= {step_r[WRITE_STAGE-2:0], issue_step};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= '0;
    end else begin
      step_valid_r <= {step_valid_r[WRITE_STAGE-2:0], issue};
    end
  end

  always_comb begin
    at_entry = step_r[ENTRY_STAGE-1];
    at_entry.valid = step_valid_r[ENTRY_STAGE-1];
    before_add = step_r[ADD_STAGE-2];
    before_add.valid = step_valid_r[ADD_STAGE-2];
    at_add = step_r[ADD_STAGE-1];
    at_add.valid = step_valid_r[ADD_STAGE-1];
    at_exit = step_r[EXIT_STAGE-1];
    at_exit.valid = step_valid_r[EXIT_STAGE-1];
    at_write = step_r[WRITE_STAGE-1];
    at_write.valid = step_valid_r[WRITE_STAGE-1];
  end

  // node amplitude squared, i^2 / 4096
  logic [SQUARE_W-1:0] node_square;
  fp32_t square;
  logic square_valid;
  logic [5:0] unit_valid;

  assign node_square = SQUARE_W'({group_r, slot_r} * {group_r, slot_r});

  ozk_fp_from_fixed #(
      .WIDTH(SQUARE_W),
      .FRAC (2 * NODE_W)
  ) u_square (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .i_data (node_square),
      .i_scale('0),
      .o_valid(square_valid),
      .o_data (square)
  );

  // Horner loop
  cfp32_t [FEEDBACK_DELAY-1:0] feedback_r;
  cfp32_t accumulator;
  cfp32_t product;
  cfp32_t coefficient;
  cfp32_t horner;
  fp32_t multiplier;

  assign accumulator = at_entry.first ? '{re: FP_ZERO, im: FP_ZERO} : feedback_r[FEEDBACK_DELAY-1];
  assign multiplier  = at_entry.op.by_square ? square : FP_ONE;

  // the coefficient is selected a clock ahead of the adders
  always_ff @(posedge i_clk) begin
    if (before_add.op.with_coeff) begin
      coefficient <= theta_r[before_add.op.coeff];
    end else begin
      coefficient <= '{re: FP_ZERO, im: FP_ZERO};
    end
  end

  always_ff @(posedge i_clk) begin
    feedback_r[0] <= horner;
    for (int stage = 1; stage < FEEDBACK_DELAY; stage++) begin
      feedback_r[stage] <= feedback_r[stage-1];
    end
  end

  ozk_fp_mul u_mul_re (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (at_entry.valid),
      .i_a      (accumulator.re),
      .i_b      (multiplier),
      .o_valid  (unit_valid[0]),
      .o_product(product.re)
  );

  ozk_fp_mul u_mul_im (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (at_entry.valid),
      .i_a      (accumulator.im),
      .i_b      (multiplier),
      .o_valid  (unit_valid[1]),
      .o_product(product.im)
  );

  ozk_fp_add u_add_re (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(at_add.valid),
      .i_a    (product.re),
      .i_b    (coefficient.re),
      .o_valid(unit_valid[2]),
      .o_sum  (horner.re)
  );

  ozk_fp_add u_add_im (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(at_add.valid),
      .i_a    (product.im),
      .i_b    (coefficient.im),
      .o_valid(unit_valid[3]),
      .o_sum  (horner.im)
  );

  // Q3.13 conversion and write
  lut_value_t value_i;
  lut_value_t value_q;
  logic saturated_i;
  logic saturated_q;
  logic convert;

  assign convert = at_exit.valid && at_exit.last;

  ozk_fp_to_fixed #(
      .WIDTH(LUT_W),
      .FRAC (LUT_FRAC_BITS)
  ) u_fixed_i (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (convert),
      .i_data     (horner.re),
      .o_valid    (unit_valid[4]),
      .o_data     (value_i),
      .o_saturated(saturated_i)
  );

  ozk_fp_to_fixed #(
      .WIDTH(LUT_W),
      .FRAC (LUT_FRAC_BITS)
  ) u_fixed_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (convert),
      .i_data     (horner.im),
      .o_valid    (unit_valid[5]),
      .o_data     (value_q),
      .o_saturated(saturated_q)
  );

  logic write;

  assign write = at_write.valid && at_write.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lut_wr.valid <= 1'b0;
      written_r <= '0;
      sat_count_r <= '0;
      done_r <= 1'b0;
    end else begin
      o_lut_wr.valid <= write;
      done_r <= state_r == ST_DONE;
      if (state_r == ST_IDLE && i_start) begin
        written_r   <= '0;
        sat_count_r <= '0;
      end else if (write) begin
        written_r <= written_r + 1'b1;
        if (saturated_i || saturated_q) sat_count_r <= sat_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_lut_wr.bank   <= bank_r;
    o_lut_wr.branch <= at_write.branch;
    o_lut_wr.node   <= at_write.node;
    o_lut_wr.data   <= '{i: value_i, q: value_q};
  end

  assign o_busy = state_r != ST_IDLE;
  assign o_done = done_r;
  assign o_sat_count = sat_count_r;

`ifndef SYNTHESIS
  read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_theta_rd_req && !i_theta_rd_gnt |=> o_theta_rd_req && $stable(
      o_theta_rd_index
  ));
  op_list_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) append |-> op_count_r < OP_W'(MAX_OPS));
  op_list_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_EVAL |-> op_count_r != '0);
  write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> written_r < ENTRY_W'(ENTRIES));
  units_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    square_valid == at_entry.valid && unit_valid[1:0] == {2{at_add.valid}} &&
    unit_valid[3:2] == {2{at_exit.valid}} && unit_valid[5:4] == {2{at_write.valid && at_write.last}});
  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
