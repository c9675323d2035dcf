module ozk_bank_swap_formal
  import ozk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_tx_valid,
    input logic        i_tx_slot,
    input logic        i_play_valid,
    input logic        i_play_first,
    input logic        i_src_play,
    input logic [31:0] i_strobe_timeout,

    input logic                  i_apb_lut_req,
    input logic     [NODE_W-1:0] i_apb_lut_node,
    input logic                  i_enable_wr,
    input logic                  i_enable_value,
    input logic                  i_discard_req,
    input logic                  i_config_req,
    input logic                  i_job_busy,
    input logic                  i_job_bypass,
    input bank_op_e              i_job_op,
    input logic                  i_job_lut_req,
    input logic     [NODE_W-1:0] i_job_lut_node
);

  localparam int BRANCHES = 2;
  localparam int WINDOW_STAGE = 1 + CORDIC_LATENCY;
  localparam int READ_STAGE = WINDOW_STAGE + 1;
  localparam int ROUND_STAGE = ACT_LATENCY - LIMITER_LATENCY;
  localparam logic [CHAIN_W-1:0] CHAIN = '0;

  // actuator and bank manager of one chain
  logic arm;
  sel_e [0:0] arm_sel;
  logic arm_now;
  logic withdraw;
  logic ack;
  logic armed;
  logic drain;
  sel_e live_sel;
  lut_write_t [0:0] lut_wr;
  bank_status_t [0:0] statuses;
  bank_status_t status;
  lut_write_t apb_lut_wr;
  lut_write_t job_lut_wr;
  logic discard;
  logic config_clear;
  bank_op_e job_op;
  logic apb_config;
  logic apb_ctrl_refused;
  logic apb_enable;
  logic apb_lut;

  ozk_actuator #(
      .BRANCHES(BRANCHES)
  ) u_act (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tx_valid      (i_tx_valid),
      .i_tx_slot       (i_tx_slot),
      .i_tx_pair       ('0),
      .i_play          ('{valid: i_play_valid, first: i_play_first, pair: '0}),
      .i_src_play      (i_src_play),
      .i_arm           (arm),
      .i_arm_sel       (arm_sel[0]),
      .i_arm_now       (arm_now),
      .i_withdraw      (withdraw),
      .i_strobe_timeout(i_strobe_timeout),
      .o_ack           (ack),
      .o_timeout_hit   (),
      .o_armed         (armed),
      .o_drain         (drain),
      .o_live_sel      (live_sel),
      .i_branch_cfg    ('0),
      .i_peak_limit    ('0),
      .o_guard_hit     (),
      .i_lut_wr        (lut_wr[0]),
      .i_lut_rd_en     (1'b0),
      .i_lut_rd_bank   (1'b0),
      .i_lut_rd_branch ('0),
      .i_lut_rd_node   ('0),
      .o_lut_rd_data   (),
      .o_tap           (),
      .o_dac_valid     (),
      .o_dac_pair      ()
  );

  ozk_bank_mgr #(
      .CHAINS  (1),
      .BRANCHES(BRANCHES)
  ) u_bank_mgr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_arm             (arm),
      .o_arm_sel         (arm_sel),
      .o_arm_now         (arm_now),
      .o_withdraw        (withdraw),
      .i_ack             (ack),
      .i_live_sel        (live_sel),
      .i_armed           (armed),
      .i_drain           (drain),
      .o_lut_wr          (lut_wr),
      .i_apb_lut_wr      (apb_lut_wr),
      .i_apb_lut_chain   (CHAIN),
      .i_apb_theta_req   (1'b0),
      .i_apb_theta_we    (1'b0),
      .i_apb_theta_chain (CHAIN),
      .i_apb_theta_bank  (1'b0),
      .i_apb_theta_coeff ('0),
      .i_apb_theta_imag  (1'b0),
      .i_apb_theta_wdata ('0),
      .o_apb_theta_rdata (),
      .i_enable_wr       (apb_enable),
      .i_enable_chain    (CHAIN),
      .i_enable_value    (i_enable_value),
      .i_discard         (discard),
      .i_config_clear    (config_clear),
      .i_config_chain    (CHAIN),
      .o_status          (statuses),
      .o_log             (),
      .i_job_busy        (i_job_busy),
      .i_job_chain       (CHAIN),
      .i_job_bypass      (i_job_bypass),
      .i_job_op          (job_op),
      .i_job_op_chain    (CHAIN),
      .o_job_op_done     (),
      .o_job_op_ok       (),
      .o_job_op_bank     (),
      .i_job_lut_wr      (job_lut_wr),
      .i_job_lut_chain   (CHAIN),
      .i_job_theta_req   (1'b0),
      .i_job_theta_we    (1'b0),
      .i_job_theta_chain (CHAIN),
      .i_job_theta_bank  (1'b0),
      .i_job_theta_coeff ('0),
      .i_job_theta_wdata ('0),
      .o_job_theta_gnt   (),
      .o_job_theta_rvalid(),
      .o_job_theta_rdata ()
  );

  // register block and sequencer checks
  // the bank manager takes APB stores and job requests as already checked, so the checks of
  // ozk_regs, ozk_regs_chain and the sequencer are copied here
  logic job_owns_shadow;

  assign status = statuses[0];

  assign job_owns_shadow = status.owner[status.shadow] == OWNER_JOB;

  // one APB write commits per clock, and DISCARD rides on a CH_CTRL write
  assign apb_config = i_config_req && status.config_open;
  assign apb_ctrl_refused = i_enable_value && status.enable_refused ||
      i_discard_req && (status.store_err != ERR_NONE || i_job_busy);
  assign apb_enable = i_enable_wr && !i_config_req && !apb_ctrl_refused;
  assign apb_lut = i_apb_lut_req && !i_config_req && !i_enable_wr;

  always_comb begin
    apb_lut_wr = '0;
    apb_lut_wr.valid = apb_lut && status.store_err == ERR_NONE;
    apb_lut_wr.bank = status.shadow;
    apb_lut_wr.node = i_apb_lut_node;

    job_lut_wr = '0;
    job_lut_wr.valid = i_job_lut_req && i_job_busy && job_owns_shadow && status.shadow_open;
    job_lut_wr.bank = status.shadow;
    job_lut_wr.node = i_job_lut_node;
  end

  assign job_op = i_job_busy ? i_job_op : BANK_OP_NONE;
  assign discard = apb_enable && i_discard_req;
  assign config_clear = apb_config;

  // tag of the pair in each stage, stage 1 takes the live selection
  sel_e pair_tag_r[2:ACT_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 2; stage <= ACT_LATENCY; stage++) pair_tag_r[stage] <= SEL_BYPASS;
    end else begin
      pair_tag_r[2] <= live_sel;
      for (int stage = 3; stage <= ACT_LATENCY; stage++) pair_tag_r[stage] <= pair_tag_r[stage-1];
    end
  end

  sel_e write_sel;
  logic write_idle_bank;
  logic tag_carried;
  logic read_own_tag;
  logic bypass_own_tag;
  logic live_committed;

  assign write_sel = lut_wr[0].bank ? SEL_BANK1 : SEL_BANK0;

  always_comb begin
    write_idle_bank = live_sel != write_sel;
    for (int stage = 2; stage <= ACT_LATENCY; stage++) begin
      if (pair_tag_r[stage] == write_sel) write_idle_bank = 1'b0;
    end
    write_idle_bank = !lut_wr[0].valid || write_idle_bank;

    tag_carried = 1'b1;
    for (int stage = 2; stage < ROUND_STAGE; stage++) begin
      if (u_act.tag_r[stage] != pair_tag_r[stage]) tag_carried = 1'b0;
    end
  end

  assign read_own_tag = u_act.g_branch[0].u_lut_branch.read_bank ==
      (pair_tag_r[READ_STAGE] == SEL_BANK1) && u_act.g_branch[1].u_lut_branch.read_bank ==
      (pair_tag_r[READ_STAGE] == SEL_BANK1);
  assign bypass_own_tag = (u_act.tag_r[ROUND_STAGE-1] == SEL_BYPASS) ==
      (pair_tag_r[ROUND_STAGE-1] == SEL_BYPASS);

  assign live_committed = status.live == SEL_BYPASS ||
      status.state[status.live == SEL_BANK1] == BANK_COMMITTED;

  // verilog_format: off
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_write_idle_bank : assert (write_idle_bank);
      a_tag_carried : assert (tag_carried);
      a_read_own_tag : assert (read_own_tag);
      a_bypass_own_tag : assert (bypass_own_tag);
      a_live_committed : assert (live_committed);
    end
  end
`else
  a_write_idle_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_idle_bank);

  a_tag_carried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_carried);

  a_read_own_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_own_tag);

  a_bypass_own_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass_own_tag);

  a_live_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_committed);
`endif
  // verilog_format: on

endmodule
