module ozk_solver
  import ozk_pkg::*;
  import ozk_fp_pkg::*;
  import ozk_solver_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                     i_start,
    input  solve_mode_e              i_mode,
    input  solver_cfg_t              i_cfg,
    input  col_shift_t  [COEFFS-1:0] i_col_shift,
    output logic                     o_busy,
    output logic                     o_done,
    output logic                     o_fail,
    output err_e                     o_err,
    output fp32_t                    o_cond_estimate,
    output fp32_t                    o_theta_norm,

    input  logic                     i_gram_we,
    input  logic                     i_gram_rd,
    input  logic   [GRAM_ADDR_W-1:0] i_gram_addr,
    input  cfp32_t                   i_gram_wdata,
    output logic                     o_gram_rd_valid,
    output cfp32_t                   o_gram_rd_data,

    output logic                 o_theta_rd_req,
    output logic   [COEFF_W-1:0] o_theta_rd_index,
    input  logic                 i_theta_rd_gnt,
    input  logic                 i_theta_rd_valid,
    input  cfp32_t               i_theta_rd_data,

    output logic                 o_theta_wr_valid,
    output logic   [COEFF_W-1:0] o_theta_wr_index,
    output cfp32_t               o_theta_wr_data,
    input  logic                 i_theta_wr_gnt
);


  logic accept;
  logic idle;
  logic busy;
  solver_slot_t slot;
  logic read_request;
  logic [GRAM_ADDR_W-1:0] read_addr;
  logic read_grant;
  logic diagonal_write;
  logic [GRAM_ADDR_W-1:0] diagonal_addr;
  cfp32_t diagonal_data;
  logic [COEFF_W-1:0] step;
  logic write_request;
  logic [GRAM_ADDR_W-1:0] write_addr;
  cfp32_t write_data;
  logic out_issue;
  logic [COEFF_W-1:0] out_index;

  logic mac_valid;
  cfp32_t mac_a;
  cfp32_t mac_b;
  solver_slot_t slot_r;
  cfp32_t rdata_r;
  cfp32_t held_b_r;
  logic result_valid;
  logic [COEFF_W-1:0] result_index;
  logic [$bits(solver_tag_e)-1:0] result_tag_bits;
  solver_tag_e result_tag;
  cfp32_t result;
  logic mac_active;
  logic rsqrt_start;
  logic rsqrt_ready;
  logic rsqrt_valid;
  fp32_t rsqrt_data;
  logic compare_valid;
  fp32_t compare_value;
  fp32_t compare_limit;
  logic compare_done;
  logic compare_less;
  logic compare_equal;
  logic compare_greater;

  logic ram_en;
  logic ram_we;
  logic [GRAM_ADDR_W-1:0] ram_addr;
  cfp32_t ram_wdata;
  cfp32_t ram_rdata;

  assign result_tag = solver_tag_e'(result_tag_bits);

  // schedule
  ozk_solver_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_mode           (i_mode),
      .i_cfg            (i_cfg),
      .o_accept         (accept),
      .o_idle           (idle),
      .o_busy           (busy),
      .o_done           (o_done),
      .o_fail           (o_fail),
      .o_err            (o_err),
      .o_slot           (slot),
      .o_read_request   (read_request),
      .o_read_addr      (read_addr),
      .i_write_request  (write_request),
      .o_diagonal_write (diagonal_write),
      .o_diagonal_addr  (diagonal_addr),
      .o_diagonal_data  (diagonal_data),
      .o_step           (step),
      .i_result_valid   (result_valid),
      .i_result_index   (result_index),
      .i_result_tag     (result_tag),
      .i_result         (result),
      .i_mac_active     (mac_active),
      .o_rsqrt_start    (rsqrt_start),
      .i_rsqrt_ready    (rsqrt_ready),
      .i_rsqrt_valid    (rsqrt_valid),
      .i_rsqrt_data     (rsqrt_data),
      .o_compare_valid  (compare_valid),
      .o_compare_value  (compare_value),
      .o_compare_limit  (compare_limit),
      .i_compare_done   (compare_done),
      .i_compare_greater(compare_greater),
      .o_theta_rd_req   (o_theta_rd_req),
      .o_theta_rd_index (o_theta_rd_index),
      .i_theta_rd_gnt   (i_theta_rd_gnt),
      .i_theta_rd_valid (i_theta_rd_valid),
      .i_theta_rd_data  (i_theta_rd_data),
      .o_out_issue      (out_issue),
      .o_out_index      (out_index),
      .i_theta_wr_valid (o_theta_wr_valid),
      .i_theta_wr_gnt   (i_theta_wr_gnt)
  );

  // column exponents and solve figures
  cfp32_t unscaled;
  cfp32_t balanced;

  ozk_solver_check u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_accept       (accept),
      .i_col_shift    (i_col_shift),
      .i_slot_index   (slot.index),
      .i_read_data    (rdata_r),
      .o_balanced     (balanced),
      .i_result_valid (result_valid),
      .i_result_index (result_index),
      .i_result_tag   (result_tag),
      .i_result       (result),
      .o_unscaled     (unscaled),
      .o_cond_estimate(o_cond_estimate),
      .o_theta_norm   (o_theta_norm)
  );

  // result writes into the store
  always_comb begin
    write_request = 1'b0;
    write_addr = GRAM_RHS_BASE + GRAM_ADDR_W'(result_index);
    write_data = result;
    if (result_valid) begin
      case (result_tag)
        TAG_ROW: begin
          write_request = result_index != step;
          write_addr = gram_element(step, result_index);
        end
        TAG_SCALE: begin
          write_request = 1'b1;
          write_addr = gram_element(step, result_index);
        end
        TAG_FORWARD_Y, TAG_TRACK: write_request = 1'b1;
        TAG_BACK_X: begin
          write_request = 1'b1;
          write_data = unscaled;
        end
        default: ;
      endcase
    end
  end

  assign read_grant = read_request && !write_request;

  // Gram store, result writes ahead of reads
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = read_addr;
    ram_wdata = write_data;
    if (idle) begin
      ram_en = i_gram_we || i_gram_rd;
      ram_we = i_gram_we;
      ram_addr = i_gram_addr;
      ram_wdata = i_gram_wdata;
    end else if (write_request) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = write_addr;
    end else if (diagonal_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = diagonal_addr;
      ram_wdata = diagonal_data;
    end else if (read_grant) begin
      ram_en = 1'b1;
    end
  end

  ozk_ram_sp #(
      .DEPTH(GRAM_DEPTH),
      .WIDTH($bits(cfp32_t))
  ) u_gram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gram_rd_valid <= 1'b0;
    end else begin
      o_gram_rd_valid <= idle && i_gram_rd && !i_gram_we;
    end
  end

  assign o_gram_rd_data = ram_rdata;

  // multiply-accumulate operands
  // The RAM output is registered before the operand muxes, so the macro
  // access time does not share a stage with the first partial product.
  always_ff @(posedge i_clk) begin
    slot_r  <= slot;
    rdata_r <= ram_rdata;
    if (!i_rst_n) slot_r.valid <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (slot_r.hold_b) held_b_r <= slot_r.balance ? balanced : rdata_r;
  end

  always_comb begin
    mac_valid = slot_r.valid;
    if (slot_r.read) mac_a = rdata_r;
    else if (slot_r.held_a) mac_a = held_b_r;
    else mac_a = slot_r.a_value;
    case (slot_r.b_source)
      B_ONE:   mac_b = COMPLEX_ONE;
      B_RAM:   mac_b = rdata_r;
      B_HELD:  mac_b = held_b_r;
      default: mac_b = slot_r.b_value;
    endcase
  end

  ozk_fp_cmac #(
      .INDEX_W(COEFF_W),
      .TAG_W  ($bits(solver_tag_e))
  ) u_cmac (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (mac_valid),
      .i_first (slot_r.first),
      .i_last  (slot_r.last),
      .i_index (slot_r.index),
      .i_tag   (slot_r.tag),
      .i_a     (mac_a),
      .i_b     (mac_b),
      .i_c     (slot_r.c),
      .i_conj_a(slot_r.conj_a),
      .i_conj_b(slot_r.conj_b),
      .i_negate(slot_r.negate),
      .o_valid (result_valid),
      .o_index (result_index),
      .o_tag   (result_tag_bits),
      .o_result(result),
      .o_active(mac_active)
  );

  ozk_fp_rsqrt u_rsqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsqrt_start),
      .i_data (result.re),
      .o_ready(rsqrt_ready),
      .o_valid(rsqrt_valid),
      .o_data (rsqrt_data)
  );

  ozk_fp_cmp u_cmp (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (compare_valid),
      .i_a      (compare_value),
      .i_b      (compare_limit),
      .o_valid  (compare_done),
      .o_less   (compare_less),
      .o_equal  (compare_equal),
      .o_greater(compare_greater)
  );

  // theta write port, data held in the RAM output until granted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_theta_wr_valid <= 1'b0;
    end else if (out_issue) begin
      o_theta_wr_valid <= 1'b1;
    end else if (i_theta_wr_gnt) begin
      o_theta_wr_valid <= 1'b0;
    end
  end

  assign o_theta_wr_index = out_index;
  assign o_theta_wr_data = ram_rdata;
  assign o_busy = busy;

`ifndef SYNTHESIS
  // low in the first clock out of reset, whose $past values predate the reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  gram_access_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gram_we || i_gram_rd |-> !busy);
  write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_theta_wr_valid && !i_theta_wr_gnt |=> o_theta_wr_valid && $stable(
      o_theta_wr_index
  ));
  no_write_and_diagonal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) diagonal_write |-> !write_request);
  compare_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    compare_done |-> compare_greater == !(compare_less || compare_equal));
  norm_term_after_its_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && slot_r.valid && slot_r.held_a |-> $past(
      slot_r.hold_b && slot_r.balance
  ));
  no_write_while_theta_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_theta_wr_valid |-> !ram_en);
`endif

endmodule
