module ozk_tb_actuator;
  import ozk_pkg::*;

  parameter int BRANCHES = MACRO_BRANCHES;
  localparam int CFG_W = BRANCHES * $bits(branch_cfg_t);
  localparam int FIELDS = 22;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic tx_valid = 1'b0;
  logic tx_slot = 1'b0;
  pair_t tx_pair = '0;
  play_stream_t play = '0;
  logic src_play = 1'b0;

  logic arm = 1'b0;
  sel_e arm_sel = SEL_BYPASS;
  logic [31:0] strobe_timeout = '0;
  logic ack;
  logic timeout_hit;
  logic armed;
  logic drain;
  sel_e live_sel;

  branch_cfg_t [BRANCHES-1:0] branch_cfg = '0;
  mag_t peak_limit = '0;
  logic guard_hit;

  lut_write_t lut_wr = '0;
  logic lut_rd_en = 1'b0;
  logic lut_rd_bank = 1'b0;
  logic [BRANCH_W-1:0] lut_rd_branch = '0;
  logic [NODE_W-1:0] lut_rd_node = '0;
  lut_entry_t lut_rd_data;

  tap_stream_t tap;
  logic dac_valid;
  pair_t dac_pair;

  always #5 clk = ~clk;

  ozk_actuator #(
      .BRANCHES(BRANCHES)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tx_valid(tx_valid),
      .i_tx_slot(tx_slot),
      .i_tx_pair(tx_pair),
      .i_play(play),
      .i_src_play(src_play),
      .i_arm(arm),
      .i_arm_sel(arm_sel),
      .i_arm_now(1'b0),
      .i_withdraw(1'b0),
      .i_strobe_timeout(strobe_timeout),
      .o_ack(ack),
      .o_timeout_hit(timeout_hit),
      .o_armed(armed),
      .o_drain(drain),
      .o_live_sel(live_sel),
      .i_branch_cfg(branch_cfg),
      .i_peak_limit(peak_limit),
      .o_guard_hit(guard_hit),
      .i_lut_wr(lut_wr),
      .i_lut_rd_en(lut_rd_en),
      .i_lut_rd_bank(lut_rd_bank),
      .i_lut_rd_branch(lut_rd_branch),
      .i_lut_rd_node(lut_rd_node),
      .o_lut_rd_data(lut_rd_data),
      .o_tap(tap),
      .o_dac_valid(dac_valid),
      .o_dac_pair(dac_pair)
  );

  // stimulus line fields
  logic [3:0] f_rst_n;
  logic [3:0] f_valid;
  logic [3:0] f_slot;
  logic [63:0] f_pair;
  logic [3:0] f_src_play;
  logic [3:0] f_play_valid;
  logic [3:0] f_play_first;
  logic [63:0] f_play_pair;
  logic [3:0] f_arm;
  logic [3:0] f_arm_sel;
  logic [31:0] f_timeout;
  logic [15:0] f_limit;
  logic [3:0] f_wr_valid;
  logic [3:0] f_wr_bank;
  logic [3:0] f_wr_branch;
  logic [7:0] f_wr_node;
  logic [31:0] f_wr_data;
  logic [3:0] f_rd_en;
  logic [3:0] f_rd_bank;
  logic [3:0] f_rd_branch;
  logic [7:0] f_rd_node;
  logic [CFG_W-1:0] f_cfg;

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
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          f_rst_n,
          f_valid,
          f_slot,
          f_pair,
          f_src_play,
          f_play_valid,
          f_play_first,
          f_play_pair,
          f_arm,
          f_arm_sel,
          f_timeout,
          f_limit,
          f_wr_valid,
          f_wr_bank,
          f_wr_branch,
          f_wr_node,
          f_wr_data,
          f_rd_en,
          f_rd_bank,
          f_rd_branch,
          f_rd_node,
          f_cfg
      );
      if (count != FIELDS) begin
        if ($feof(stim_fd)) break;
        $fatal(1, "stimulus line %0d has %0d fields", cycle, count);
      end

      // outputs of this line are recorded before its inputs are driven
      $fwrite(out_fd, "%h %h %h %h %h %h %h %h %h %h %h %h\n", dac_valid, dac_pair, ack,
              timeout_hit, armed, drain, live_sel, guard_hit, tap.valid, tap.slot, tap.pair,
              lut_rd_data);

      rst_n <= f_rst_n[0];
      tx_valid <= f_valid[0];
      tx_slot <= f_slot[0];
      tx_pair <= f_pair;
      src_play <= f_src_play[0];
      play.valid <= f_play_valid[0];
      play.first <= f_play_first[0];
      play.pair <= f_play_pair;
      arm <= f_arm[0];
      arm_sel <= sel_e'(f_arm_sel[1:0]);
      strobe_timeout <= f_timeout;
      peak_limit <= f_limit;
      lut_wr.valid <= f_wr_valid[0];
      lut_wr.bank <= f_wr_bank[0];
      lut_wr.branch <= f_wr_branch;
      lut_wr.node <= f_wr_node[NODE_W-1:0];
      lut_wr.data <= f_wr_data;
      lut_rd_en <= f_rd_en[0];
      lut_rd_bank <= f_rd_bank[0];
      lut_rd_branch <= f_rd_branch;
      lut_rd_node <= f_rd_node[NODE_W-1:0];
      branch_cfg <= f_cfg;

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
