module ozk_regs_global
  import ozk_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,

    // register access, decoded by the register block
    input logic i_global,
    input logic [15:0] i_word_addr,
    input logic [31:0] i_wdata,
    input logic [3:0] i_strb,
    input logic i_write,
    output logic o_hit,
    output logic o_value_ok,
    output logic [31:0] o_rdata,

    // settings
    output ilc_cfg_t o_ilc_cfg,
    output cap_cfg_t o_cap_cfg,
    output solver_cfg_t o_solver_cfg,
    output logic [15:0] o_margin,
    output logic [31:0] o_strobe_timeout,
    output logic [31:0] o_timer_interval,
    output logic o_auto_track,
    output logic o_auto_monitor,
    output logic [CHAINS-1:0] o_auto_chains,
    output fp32_t o_nmse_alarm,
    output logic [15:0] o_peak_tolerance,
    output logic o_align_fixed,
    output search_window_t o_search_window,
    output logic [CHAIN_W-1:0] o_orx_select,
    output logic [IRQ_BITS-1:0] o_irq_enable,
    output cap_mem_e o_page_mem,
    output logic o_page_bit
);

  // plain read-write registers
  localparam int RW_COUNT = 26;
  localparam int RW_IRQ_ENABLE = 0;
  localparam int RW_ILC_CTRL = 1;
  localparam int RW_ILC_STEP = 2;
  localparam int RW_ILC_RHO = 3;
  localparam int RW_ILC_INIT_GAIN = 4;
  localparam int RW_ILC_AMP_THRESHOLD = 5;
  localparam int RW_ILC_PA_MAX = 6;
  localparam int RW_CAP_CTRL = 7;
  localparam int RW_CAP_SETTLE = 8;
  localparam int RW_CAP_WATCHDOG = 9;
  localparam int RW_CAP_REJECT_LIMIT = 10;
  localparam int RW_CAP_BLANK_THRESHOLD = 11;
  localparam int RW_CAP_SLIP_COHERENCE = 12;
  localparam int RW_CAP_WINDOW_PAGE = 13;
  localparam int RW_SOLVER_LOADING = 14;
  localparam int RW_SOLVER_COND_LIMIT = 15;
  localparam int RW_SOLVER_NORM_LIMIT = 16;
  localparam int RW_TRACK_MU = 17;
  localparam int RW_MARGIN = 18;
  localparam int RW_STROBE_TIMEOUT = 19;
  localparam int RW_TIMER_INTERVAL = 20;
  localparam int RW_AUTO_CTRL = 21;
  localparam int RW_NMSE_ALARM = 22;
  localparam int RW_CAP_SEARCH_WINDOW = 23;
  localparam int RW_PEAK_TOLERANCE = 24;
  localparam int RW_TRACK_AMP_THRESHOLD = 25;

  localparam int ILC_CTRL_ALIGN_FIXED = 6;
  localparam int SEARCH_START_LSB = 0;
  localparam int SEARCH_LAGS_LSB = 16;

  localparam logic [31:0] AUTO_CHAINS_MASK = ((1 << CHAINS) - 1) << 8;

  localparam logic [15:0] RW_OFFSET[RW_COUNT] = '{
      REG_IRQ_ENABLE,
      REG_ILC_CTRL,
      REG_ILC_STEP,
      REG_ILC_RHO,
      REG_ILC_INIT_GAIN,
      REG_ILC_AMP_THRESHOLD,
      REG_ILC_PA_MAX,
      REG_CAP_CTRL,
      REG_CAP_SETTLE,
      REG_CAP_WATCHDOG,
      REG_CAP_REJECT_LIMIT,
      REG_CAP_BLANK_THRESHOLD,
      REG_CAP_SLIP_COHERENCE,
      REG_CAP_WINDOW_PAGE,
      REG_SOLVER_LOADING,
      REG_SOLVER_COND_LIMIT,
      REG_SOLVER_NORM_LIMIT,
      REG_TRACK_MU,
      REG_MARGIN,
      REG_STROBE_TIMEOUT,
      REG_TIMER_INTERVAL,
      REG_AUTO_CTRL,
      REG_NMSE_ALARM,
      REG_CAP_SEARCH_WINDOW,
      REG_PEAK_TOLERANCE,
      REG_TRACK_AMP_THRESHOLD
  };

  localparam logic [31:0] RW_MASK[RW_COUNT] = '{
      32'h0000_000F,
      32'h0000_F77F,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_0003,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_0107,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0003 | AUTO_CHAINS_MASK,
      32'hFFFF_FFFF,
      32'h01FF_03FF,
      32'h0000_FFFF,
      32'h0000_FFFF
  };

  localparam logic [31:0] RW_RESET[RW_COUNT] = '{
      32'h0000_0000,
      32'h0000_D408,
      32'h0000_2000,
      32'h0000_2000,
      32'h0000_2000,
      32'h0000_0400,
      32'h0000_7FFF,
      32'h0000_0000,
      32'h0000_0100,
      32'h0010_0000,
      32'h0000_0010,
      32'h0000_1000,
      32'h0000_4000,
      32'h0000_0000,
      32'h3586_37BD,
      32'h4A09_5440,
      32'h4280_0000,
      32'h3F00_0000,
      32'h0000_1425,
      32'h0009_6000,
      32'h00EA_6000,
      AUTO_CHAINS_MASK,
      32'h3C23_D70A,
      32'h0080_0001,
      32'h0000_8000,
      32'h0000_0400
  };

  localparam int PAGE_FIELD_PAGE = 8;

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  logic [RW_COUNT-1:0] rw_hit;
  logic [RW_COUNT-1:0][31:0] rw_r;
  logic [31:0] rw_new;

  always_comb begin
    for (int r = 0; r < RW_COUNT; r++) begin
      rw_hit[r] = i_global && i_word_addr == RW_OFFSET[r];
    end
  end

  // strobed bytes merged into the register
  always_comb begin
    rw_new  = '0;
    o_rdata = '0;
    for (int r = 0; r < RW_COUNT; r++) begin
      if (rw_hit[r]) begin
        rw_new  = ((rw_r[r] & ~strobe_mask(i_strb)) | (i_wdata & strobe_mask(i_strb))) & RW_MASK[r];
        o_rdata = rw_r[r];
      end
    end
  end

  // field ranges
  always_comb begin
    o_value_ok = 1'b1;
    if (rw_hit[RW_ILC_CTRL]) begin
      o_value_ok = rw_new[3:0] != 4'd0 && int'(rw_new[10:8]) <= MAX_LOG2_L &&
          int'(rw_new[15:12]) >= MIN_LOG2_N && int'(rw_new[15:12]) <= MAX_LOG2_N;
    end
    if (rw_hit[RW_CAP_CTRL]) begin
      o_value_ok = int'(rw_new[1:0]) < CHAINS;
    end
    if (rw_hit[RW_CAP_WINDOW_PAGE]) begin
      o_value_ok = rw_new[2:0] <= 3'(CAP_MEM_OBS1);
    end
    if (rw_hit[RW_CAP_SEARCH_WINDOW]) begin
      o_value_ok = rw_new[SEARCH_LAGS_LSB+:SEARCH_LAGS_W] != '0 &&
          int'(rw_new[SEARCH_LAGS_LSB+:SEARCH_LAGS_W]) <= SEARCH_MAX_LAGS;
    end
  end

  assign o_hit = |rw_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RW_COUNT; r++) begin
        rw_r[r] <= RW_RESET[r];
      end
    end else begin
      for (int r = 0; r < RW_COUNT; r++) begin
        if (i_write && rw_hit[r]) rw_r[r] <= rw_new;
      end
    end
  end

  // settings
  always_comb begin
    o_ilc_cfg.iterations = rw_r[RW_ILC_CTRL][3:0];
    o_ilc_cfg.gain_law = rw_r[RW_ILC_CTRL][4];
    o_ilc_cfg.auto_step = rw_r[RW_ILC_CTRL][5];
    o_ilc_cfg.log2_l = rw_r[RW_ILC_CTRL][10:8];
    o_ilc_cfg.log2_n = rw_r[RW_ILC_CTRL][15:12];
    o_ilc_cfg.beta = rw_r[RW_ILC_STEP][STEP_W-1:0];
    o_ilc_cfg.rho = rw_r[RW_ILC_RHO][STEP_W-1:0];
    o_ilc_cfg.init_gain = rw_r[RW_ILC_INIT_GAIN][STEP_W-1:0];
    o_ilc_cfg.amp_threshold = rw_r[RW_ILC_AMP_THRESHOLD][MAG_W-1:0];
    o_ilc_cfg.pa_max = rw_r[RW_ILC_PA_MAX][MAG_W-1:0];
    o_ilc_cfg.track_threshold = rw_r[RW_TRACK_AMP_THRESHOLD][MAG_W-1:0];

    o_cap_cfg.settle = rw_r[RW_CAP_SETTLE][15:0];
    o_cap_cfg.watchdog = rw_r[RW_CAP_WATCHDOG];
    o_cap_cfg.reject_limit = rw_r[RW_CAP_REJECT_LIMIT][7:0];
    o_cap_cfg.blank_threshold = rw_r[RW_CAP_BLANK_THRESHOLD];
    o_cap_cfg.slip_coherence = rw_r[RW_CAP_SLIP_COHERENCE][15:0];

    o_solver_cfg.loading = rw_r[RW_SOLVER_LOADING];
    o_solver_cfg.cond_limit = rw_r[RW_SOLVER_COND_LIMIT];
    o_solver_cfg.norm_limit = rw_r[RW_SOLVER_NORM_LIMIT];
    o_solver_cfg.mu = rw_r[RW_TRACK_MU];
  end

  assign o_margin = rw_r[RW_MARGIN][15:0];
  assign o_strobe_timeout = rw_r[RW_STROBE_TIMEOUT];
  assign o_timer_interval = rw_r[RW_TIMER_INTERVAL];
  assign o_auto_track = rw_r[RW_AUTO_CTRL][0];
  assign o_auto_monitor = rw_r[RW_AUTO_CTRL][1];
  assign o_auto_chains = rw_r[RW_AUTO_CTRL][8+:CHAINS];
  assign o_nmse_alarm = rw_r[RW_NMSE_ALARM];
  assign o_peak_tolerance = rw_r[RW_PEAK_TOLERANCE][15:0];
  assign o_align_fixed = rw_r[RW_ILC_CTRL][ILC_CTRL_ALIGN_FIXED];
  assign o_search_window.start = rw_r[RW_CAP_SEARCH_WINDOW][SEARCH_START_LSB+:ALIGN_DELAY_W];
  assign o_search_window.lags = rw_r[RW_CAP_SEARCH_WINDOW][SEARCH_LAGS_LSB+:SEARCH_LAGS_W];
  assign o_orx_select = rw_r[RW_CAP_CTRL][CHAIN_W-1:0];
  assign o_irq_enable = rw_r[RW_IRQ_ENABLE][IRQ_BITS-1:0];
  assign o_page_mem = cap_mem_e'(rw_r[RW_CAP_WINDOW_PAGE][2:0]);
  assign o_page_bit = rw_r[RW_CAP_WINDOW_PAGE][PAGE_FIELD_PAGE];

`ifndef SYNTHESIS
  a_one_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rw_hit));
`endif

endmodule
