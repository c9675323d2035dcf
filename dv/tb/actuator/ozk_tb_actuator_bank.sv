module ozk_tb_actuator_bank;
  import ozk_pkg::*;

  localparam int BRANCHES = MACRO_BRANCHES;
  localparam int CHAINS = 1;
  localparam int CFG_W = BRANCHES * $bits(branch_cfg_t);
  localparam int FIELDS = 21;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic tx_valid = 1'b0;
  logic tx_slot = 1'b0;
  pair_t tx_pair = '0;
  logic [31:0] strobe_timeout = '0;
  branch_cfg_t [BRANCHES-1:0] branch_cfg = '0;
  mag_t peak_limit = '0;

  // register block side, each request gated on the status as the register block does
  logic apb_wr_req = 1'b0;
  lut_write_t apb_lut_wr;
  logic [BRANCH_W-1:0] apb_wr_branch = '0;
  logic [NODE_W-1:0] apb_wr_node = '0;
  lut_entry_t apb_wr_data = '0;
  logic enable_req = 1'b0;
  logic enable_value = 1'b0;
  logic enable_wr;
  logic discard_req = 1'b0;
  logic config_req = 1'b0;
  logic discard;
  logic config_clear;

  logic job_busy = 1'b0;
  bank_op_e job_op = BANK_OP_NONE;
  logic job_wr_req = 1'b0;
  lut_write_t job_lut_wr;
  logic [BRANCH_W-1:0] job_wr_branch = '0;
  logic [NODE_W-1:0] job_wr_node = '0;
  lut_entry_t job_wr_data = '0;

  // between the two units
  logic [CHAINS-1:0] arm;
  sel_e [CHAINS-1:0] arm_sel;
  logic [CHAINS-1:0] arm_now;
  logic [CHAINS-1:0] withdraw;
  logic [CHAINS-1:0] ack;
  sel_e [CHAINS-1:0] live_sel;
  logic [CHAINS-1:0] armed;
  logic [CHAINS-1:0] drain;
  lut_write_t [CHAINS-1:0] lut_wr;
  bank_status_t [CHAINS-1:0] status;
  log_entry_t log_entry;
  logic job_op_done;
  logic job_op_ok;
  logic job_op_bank;
  fp32_t apb_theta_rdata;
  logic job_theta_gnt;
  logic job_theta_rvalid;
  logic [63:0] job_theta_rdata;

  logic timeout_hit;
  logic guard_hit;
  lut_entry_t lut_rd_data;
  tap_stream_t tap;
  logic dac_valid;
  pair_t dac_pair;

  always #5 clk = ~clk;

  assign apb_lut_wr.valid = apb_wr_req && status[0].store_err == ERR_NONE;
  assign apb_lut_wr.bank = 1'b0;
  assign apb_lut_wr.branch = apb_wr_branch;
  assign apb_lut_wr.node = apb_wr_node;
  assign apb_lut_wr.data = apb_wr_data;
  assign enable_wr = enable_req && !(enable_value && status[0].enable_refused);
  assign discard = discard_req && status[0].store_err == ERR_NONE;
  assign config_clear = config_req && status[0].config_open;
  assign job_lut_wr.valid = job_wr_req && status[0].shadow_open;
  assign job_lut_wr.bank = 1'b1;
  assign job_lut_wr.branch = job_wr_branch;
  assign job_lut_wr.node = job_wr_node;
  assign job_lut_wr.data = job_wr_data;

  ozk_bank_mgr #(
      .CHAINS  (CHAINS),
      .BRANCHES(BRANCHES)
  ) u_bank_mgr (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_arm(arm),
      .o_arm_sel(arm_sel),
      .o_arm_now(arm_now),
      .o_withdraw(withdraw),
      .i_ack(ack),
      .i_live_sel(live_sel),
      .i_armed(armed),
      .i_drain(drain),
      .o_lut_wr(lut_wr),
      .i_apb_lut_wr(apb_lut_wr),
      .i_apb_lut_chain('0),
      .i_apb_theta_req(1'b0),
      .i_apb_theta_we(1'b0),
      .i_apb_theta_chain('0),
      .i_apb_theta_bank(1'b0),
      .i_apb_theta_coeff('0),
      .i_apb_theta_imag(1'b0),
      .i_apb_theta_wdata('0),
      .o_apb_theta_rdata(apb_theta_rdata),
      .i_enable_wr(enable_wr),
      .i_enable_chain('0),
      .i_enable_value(enable_value),
      .i_discard(discard),
      .i_config_clear(config_clear),
      .i_config_chain('0),
      .o_status(status),
      .o_log(log_entry),
      .i_job_busy(job_busy),
      .i_job_chain('0),
      .i_job_op(job_op),
      .i_job_op_chain('0),
      .o_job_op_done(job_op_done),
      .o_job_op_ok(job_op_ok),
      .o_job_op_bank(job_op_bank),
      .i_job_lut_wr(job_lut_wr),
      .i_job_lut_chain('0),
      .i_job_theta_req(1'b0),
      .i_job_theta_we(1'b0),
      .i_job_theta_chain('0),
      .i_job_theta_bank(1'b0),
      .i_job_theta_coeff('0),
      .i_job_theta_wdata('0),
      .o_job_theta_gnt(job_theta_gnt),
      .o_job_theta_rvalid(job_theta_rvalid),
      .o_job_theta_rdata(job_theta_rdata)
  );

  ozk_actuator #(
      .BRANCHES(BRANCHES)
  ) u_actuator (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tx_valid(tx_valid),
      .i_tx_slot(tx_slot),
      .i_tx_pair(tx_pair),
      .i_play('0),
      .i_src_play(1'b0),
      .i_arm(arm[0]),
      .i_arm_sel(arm_sel[0]),
      .i_arm_now(arm_now[0]),
      .i_withdraw(withdraw[0]),
      .i_strobe_timeout(strobe_timeout),
      .o_ack(ack[0]),
      .o_timeout_hit(timeout_hit),
      .o_armed(armed[0]),
      .o_drain(drain[0]),
      .o_live_sel(live_sel[0]),
      .i_branch_cfg(branch_cfg),
      .i_peak_limit(peak_limit),
      .o_guard_hit(guard_hit),
      .i_lut_wr(lut_wr[0]),
      .i_lut_rd_en(1'b0),
      .i_lut_rd_bank(1'b0),
      .i_lut_rd_branch('0),
      .i_lut_rd_node('0),
      .o_lut_rd_data(lut_rd_data),
      .o_tap(tap),
      .o_dac_valid(dac_valid),
      .o_dac_pair(dac_pair)
  );

  // what the actuator and the bank manager took at each edge
  logic taken_arm;
  sel_e taken_arm_sel;
  lut_write_t taken_lut_wr;
  logic taken_apb_wr;
  logic taken_discard;
  logic taken_config;
  logic taken_job_wr;
  logic taken_enable;
  logic taken_withdraw;
  logic taken_arm_now;

  always_ff @(posedge clk) begin
    taken_arm <= arm[0];
    taken_arm_sel <= arm_sel[0];
    taken_lut_wr <= lut_wr[0];
    taken_apb_wr <= apb_lut_wr.valid;
    taken_discard <= discard;
    taken_config <= config_clear;
    taken_job_wr <= job_lut_wr.valid;
    taken_enable <= enable_wr;
    taken_withdraw <= withdraw[0];
    taken_arm_now <= arm_now[0];
  end

  logic [3:0] f_rst_n;
  logic [3:0] f_valid;
  logic [3:0] f_slot;
  logic [63:0] f_pair;
  logic [31:0] f_timeout;
  logic [15:0] f_limit;
  logic [CFG_W-1:0] f_cfg;
  logic [3:0] f_apb_wr;
  logic [3:0] f_apb_branch;
  logic [7:0] f_apb_node;
  logic [31:0] f_apb_data;
  logic [3:0] f_enable_wr;
  logic [3:0] f_enable_value;
  logic [3:0] f_discard;
  logic [3:0] f_config;
  logic [3:0] f_job_busy;
  logic [3:0] f_job_op;
  logic [3:0] f_job_wr;
  logic [3:0] f_job_branch;
  logic [7:0] f_job_node;
  logic [31:0] f_job_data;

  initial begin
    string stim_path;
    string out_path;
    int stim_fd;
    int out_fd;
    int count;
    longint cycle;
    longint max_cycles;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim= given");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out= given");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "cannot open %s", stim_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", out_path);
    $fwrite(out_fd, "# branches %0d\n", BRANCHES);

    cycle = 0;
    forever begin
      @(negedge clk);
      count = $fscanf(
          stim_fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          f_rst_n,
          f_valid,
          f_slot,
          f_pair,
          f_timeout,
          f_limit,
          f_cfg,
          f_apb_wr,
          f_apb_branch,
          f_apb_node,
          f_apb_data,
          f_enable_wr,
          f_enable_value,
          f_discard,
          f_config,
          f_job_busy,
          f_job_op,
          f_job_wr,
          f_job_branch,
          f_job_node,
          f_job_data
      );
      if (count != FIELDS) begin
        if ($feof(stim_fd)) break;
        $fatal(1, "stimulus line %0d has %0d fields", cycle, count);
      end

      // outputs of this line are recorded before its inputs are driven
      $fwrite(out_fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
              dac_valid, dac_pair, ack[0], timeout_hit, armed[0], drain[0], live_sel[0], guard_hit,
              taken_arm, taken_arm_sel, taken_lut_wr, status[0], log_entry, job_op_done, job_op_ok,
              job_op_bank, taken_apb_wr, taken_discard, taken_config, taken_job_wr, taken_enable,
              taken_withdraw, taken_arm_now);

      rst_n <= f_rst_n[0];
      tx_valid <= f_valid[0];
      tx_slot <= f_slot[0];
      tx_pair <= f_pair;
      strobe_timeout <= f_timeout;
      peak_limit <= f_limit;
      branch_cfg <= f_cfg;
      apb_wr_req <= f_apb_wr[0];
      apb_wr_branch <= f_apb_branch;
      apb_wr_node <= f_apb_node[NODE_W-1:0];
      apb_wr_data <= f_apb_data;
      enable_req <= f_enable_wr[0];
      enable_value <= f_enable_value[0];
      discard_req <= f_discard[0];
      config_req <= f_config[0];
      job_busy <= f_job_busy[0];
      job_op <= bank_op_e'(f_job_op);
      job_wr_req <= f_job_wr[0];
      job_wr_branch <= f_job_branch;
      job_wr_node <= f_job_node[NODE_W-1:0];
      job_wr_data <= f_job_data;

      cycle++;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end

    $fwrite(out_fd, "# end %0d\n", cycle);
    $fclose(out_fd);
    $fclose(stim_fd);
    $display("stimulus done: %0d cycles", cycle);
    $finish;
  end

  // cycle watchdog, independent of the stimulus loop
  initial begin
    int limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 4_000_000;
    repeat (limit + 16) @(posedge clk);
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
