typedef enum int {
  ACCESS_RW,
  ACCESS_RO,
  ACCESS_W1C,
  ACCESS_WO,
  ACCESS_WC
} access_e;

// one register word as seen from the bus; first and second are two legal
// values whose byte-wise merges are legal too, zero when not exercised
typedef struct {
  string name;
  logic [15:0] addr;
  access_e access;
  logic [31:0] read_mask;
  logic [31:0] reset;
  logic [31:0] first;
  logic [31:0] second;
} register_t;

register_t registers[$];

localparam logic [31:0] BUILD_VALUE = 32'(BUILD) | 32'(CHAINS) << 4
      | 32'(BUILD == BUILD_MACRO ? MACRO_BRANCHES : SMALL_BRANCHES) << 8 | 32'(ORX_WIDTH) << 16;
localparam int BRANCH_COUNT = BUILD == BUILD_MACRO ? MACRO_BRANCHES : SMALL_BRANCHES;

function automatic void add_register(string name, logic [15:0] addr, access_e access,
                                     logic [31:0] read_mask, logic [31:0] reset,
                                     logic [31:0] first = 0, logic [31:0] second = 0);
  register_t entry;
  entry.name = name;
  entry.addr = addr;
  entry.access = access;
  entry.read_mask = read_mask;
  entry.reset = reset;
  entry.first = first;
  entry.second = second;
  registers.push_back(entry);
endfunction

function automatic void build_register_table();
  logic [31:0] chain_bits;
  registers.delete();
  chain_bits = 32'((1 << CHAINS) - 1);

  add_register("ID", REG_ID, ACCESS_RO, 32'hFFFF_FFFF, ID_VALUE);
  add_register("BUILD", REG_BUILD, ACCESS_RO, 32'h00FF_FFFF, BUILD_VALUE);
  add_register("IRQ_STATUS", REG_IRQ_STATUS, ACCESS_W1C, 32'h0000_000F, 0);
  add_register("IRQ_ENABLE", REG_IRQ_ENABLE, ACCESS_RW, 32'h0000_000F, 0, 32'h5, 32'hA);
  add_register("JOB_CMD", REG_JOB_CMD, ACCESS_WO, 32'h0, 0);
  add_register("JOB_STATUS", REG_JOB_STATUS, ACCESS_RO, 32'h0F1F_F371, 0);
  add_register("JOB_CLOCKS", REG_JOB_CLOCKS, ACCESS_RO, 32'hFFFF_FFFF, 0);
  add_register("CAP_REJECTS", REG_CAP_REJECTS, ACCESS_RO, 32'hFFFF_FFFF, 0);
  add_register("CORR_SAT_COUNT", REG_CORR_SAT_COUNT, ACCESS_RO, 32'h0000_FFFF, 0);
  add_register("ILC_CTRL", REG_ILC_CTRL, ACCESS_RW, 32'h0000_F77F, 32'h0000_D408, 32'h0000_B215,
               32'h0000_C52A);
  add_register("ILC_STEP", REG_ILC_STEP, ACCESS_RW, 32'h0000_FFFF, 32'h0000_2000, 32'h0000_A55A,
               32'h0000_3CC3);
  add_register("ILC_RHO", REG_ILC_RHO, ACCESS_RW, 32'h0000_FFFF, 32'h0000_1000, 32'h0000_1234,
               32'h0000_FEDC);
  add_register("ILC_INIT_GAIN", REG_ILC_INIT_GAIN, ACCESS_RW, 32'h0000_FFFF, 32'h0000_2000,
               32'h0000_8001, 32'h0000_7FFE);
  add_register("ILC_AMP_THRESHOLD", REG_ILC_AMP_THRESHOLD, ACCESS_RW, 32'h0000_FFFF, 32'h0000_0400,
               32'h0000_0F0F, 32'h0000_F0F0);
  add_register("ILC_PA_MAX", REG_ILC_PA_MAX, ACCESS_RW, 32'h0000_FFFF, 32'h0000_7FFF, 32'h0000_6A5C,
               32'h0000_15A3);
  add_register("CAP_CTRL", REG_CAP_CTRL, ACCESS_RW, 32'h0000_0003, 0, 32'h1, 32'(CHAINS - 1));
  add_register("CAP_SETTLE", REG_CAP_SETTLE, ACCESS_RW, 32'h0000_FFFF, 32'h0000_0100, 32'h0000_9876,
               32'h0000_0123);
  add_register("CAP_WATCHDOG", REG_CAP_WATCHDOG, ACCESS_RW, 32'hFFFF_FFFF, 32'h0010_0000,
               32'hDEAD_BEEF, 32'h2152_4110);
  add_register("CAP_REJECT_LIMIT", REG_CAP_REJECT_LIMIT, ACCESS_RW, 32'h0000_00FF, 32'h10, 32'h5A,
               32'hA5);
  add_register("CAP_BLANK_THRESHOLD", REG_CAP_BLANK_THRESHOLD, ACCESS_RW, 32'hFFFF_FFFF,
               32'h0000_1000, 32'h0123_4567, 32'h89AB_CDEF);
  add_register("CAP_SLIP_COHERENCE", REG_CAP_SLIP_COHERENCE, ACCESS_RW, 32'h0000_FFFF,
               32'h0000_4000, 32'h0000_C3A5, 32'h0000_3C5A);
  add_register("CAP_WINDOW_PAGE", REG_CAP_WINDOW_PAGE, ACCESS_RW, 32'h0000_0107, 0, 32'h0000_0103,
               32'h0000_0004);
  add_register("CAP_SEARCH_WINDOW", REG_CAP_SEARCH_WINDOW, ACCESS_RW, 32'h01FF_03FF,
               32'h0080_0001, 32'h0040_0123, 32'h0020_0010);
  add_register("SOLVER_LOADING", REG_SOLVER_LOADING, ACCESS_RW, 32'hFFFF_FFFF, 32'h3586_37BD,
               32'h3F80_0000, 32'h4049_0FDB);
  add_register("SOLVER_COND_LIMIT", REG_SOLVER_COND_LIMIT, ACCESS_RW, 32'hFFFF_FFFF, 32'h4A09_5440,
               32'h1111_2222, 32'hEEEE_DDDD);
  add_register("SOLVER_NORM_LIMIT", REG_SOLVER_NORM_LIMIT, ACCESS_RW, 32'hFFFF_FFFF, 32'h4280_0000,
               32'h0F1E_2D3C, 32'hF0E1_D2C3);
  add_register("TRACK_MU", REG_TRACK_MU, ACCESS_RW, 32'hFFFF_FFFF, 32'h3F00_0000, 32'h3E80_0000,
               32'hC180_0001);
  add_register("MARGIN", REG_MARGIN, ACCESS_RW, 32'h0000_FFFF, 32'h0000_1425, 32'h0000_2851,
               32'h0000_D7AE);
  add_register("STROBE_TIMEOUT", REG_STROBE_TIMEOUT, ACCESS_RW, 32'hFFFF_FFFF, 32'h0009_6000,
               32'h0000_1000, 32'hFFFF_0001);
  add_register("TIMER_INTERVAL", REG_TIMER_INTERVAL, ACCESS_RW, 32'hFFFF_FFFF, 32'h00EA_6000,
               32'h7654_3210, 32'h89AB_CDEF);
  // TRACK and MONITOR are left clear so that no automatic job starts
  add_register("AUTO_CTRL", REG_AUTO_CTRL, ACCESS_RW, chain_bits << 8 | 32'h3, chain_bits << 8,
               32'h0000_0A00, 32'h0000_0500);
  add_register("NMSE_ALARM", REG_NMSE_ALARM, ACCESS_RW, 32'hFFFF_FFFF, 32'h3C23_D70A, 32'h3F00_0001,
               32'h0080_0000);
  add_register("LOG_STATUS", REG_LOG_STATUS, ACCESS_RO, 32'h0000_011F, 0);
  add_register("LOG_DATA", REG_LOG_DATA, ACCESS_RO, 32'h8000_F31F, 0);

  for (int c = 0; c < CHAINS; c++) begin
    add_register($sformatf("CH%0d_CTRL", c), chain_reg(c, CH_CTRL), ACCESS_RW, 32'h1, 0);
    add_register($sformatf("CH%0d_STATUS", c), chain_reg(c, CH_STATUS), ACCESS_RO, 32'h003F_FFFF,
                 0);
    add_register($sformatf("CH%0d_PEAK_LIMIT", c), chain_reg(c, CH_PEAK_LIMIT), ACCESS_RW,
                 32'h0000_FFFF, 32'h0000_7FFF, 32'h0000_1357, 32'h0000_ECA8);
    add_register($sformatf("CH%0d_GUARD_COUNT", c), chain_reg(c, CH_GUARD_COUNT), ACCESS_WC,
                 32'hFFFF_FFFF, 0);
    add_register($sformatf("CH%0d_TIMEOUT_COUNT", c), chain_reg(c, CH_TIMEOUT_COUNT), ACCESS_WC,
                 32'hFFFF_FFFF, 0);
    add_register($sformatf("CH%0d_LUT_SAT_COUNT", c), chain_reg(c, CH_LUT_SAT_COUNT), ACCESS_WC,
                 32'hFFFF_FFFF, 0);
    add_register($sformatf("CH%0d_ALIGN_DELAY", c), chain_reg(c, CH_ALIGN_DELAY), ACCESS_RW,
                 32'h8000_03FF, 0, 32'h8000_0155, 32'h0000_02AA);
    add_register($sformatf("CH%0d_ALIGN_FRAC", c), chain_reg(c, CH_ALIGN_FRAC), ACCESS_RW,
                 32'h0000_FFFF, 0, 32'h0000_8421, 32'h0000_1248);
    add_register($sformatf("CH%0d_ALIGN_GAIN_I", c), chain_reg(c, CH_ALIGN_GAIN_I), ACCESS_RW,
                 32'h00FF_FFFF, 0, 32'h0080_0001, 32'h007F_FFFE);
    add_register($sformatf("CH%0d_ALIGN_GAIN_Q", c), chain_reg(c, CH_ALIGN_GAIN_Q), ACCESS_RW,
                 32'h00FF_FFFF, 0, 32'h00A5_5A5A, 32'h005A_A5A5);
    add_register($sformatf("CH%0d_ALIGN_STEP", c), chain_reg(c, CH_ALIGN_STEP), ACCESS_RW,
                 32'h0000_FFFF, 0, 32'h0000_4001, 32'h0000_BFFE);
    add_register($sformatf("CH%0d_NMSE_LIVE_ERR", c), chain_reg(c, CH_NMSE_LIVE_ERR), ACCESS_RO,
                 32'hFFFF_FFFF, 0);
    add_register($sformatf("CH%0d_NMSE_LIVE_REF", c), chain_reg(c, CH_NMSE_LIVE_REF), ACCESS_RO,
                 32'hFFFF_FFFF, 0);
    add_register($sformatf("CH%0d_NMSE_CAND_ERR", c), chain_reg(c, CH_NMSE_CAND_ERR), ACCESS_RO,
                 32'hFFFF_FFFF, 0);
    add_register($sformatf("CH%0d_NMSE_CAND_REF", c), chain_reg(c, CH_NMSE_CAND_REF), ACCESS_RO,
                 32'hFFFF_FFFF, 0);
    // delay plus lag stays within 15 for every byte-wise merge
    add_register($sformatf("CH%0d_BRANCH_CFG0", c), chain_reg(c, CH_BRANCH_CFG), ACCESS_RW,
                 32'h0000_0F0F, 0, 32'h0000_0305, 32'h0000_0A02);
  end
endfunction

// unmapped addresses outside the windows and the branch and coefficient arrays
function automatic void unmapped_addresses(ref logic [15:0] addresses[$]);
  logic [7:0] chain_holes[$] = '{8'h18, 8'h1C, 8'h34, 8'h3C, 8'h50, 8'h7C};
  addresses = '{
      16'h0008,
      16'h000C,
      16'h0018,
      16'h002C,
      16'h0048,
      16'h0094,
      16'h00A8,
      16'h00FC,
      16'h0500,
      16'h0FFC,
      16'h1800,
      16'h3FFC
  };
  for (int c = 0; c < CHAINS; c++) begin
    foreach (chain_holes[h]) addresses.push_back(chain_reg(c, chain_holes[h]));
  end
  if (CHAINS < MAX_CHAINS) begin
    addresses.push_back(chain_reg(CHAINS, CH_PEAK_LIMIT));
    addresses.push_back(WIN_LUT_BASE + 16'(CHAINS) * 16'h1000);
  end
  addresses.push_back(WIN_LUT_BASE + 16'(BRANCH_COUNT) * 16'h0100);
endfunction

// every readable register at its reset value, without wait states
task automatic check_reset_values(output int checked);
  logic [31:0] data;
  checked = 0;
  foreach (registers[r]) begin
    u_apb.read(registers[r].addr, data);
    checked++;
    if (u_apb.last_waits != 0) begin
      fail($sformatf("%s: %0d wait states", registers[r].name, u_apb.last_waits));
    end
    if (data !== (registers[r].reset & registers[r].read_mask)) begin
      fail($sformatf(
           "%s reads 0x%08h after reset, expected 0x%08h",
           registers[r].name,
           data,
           registers[r].reset & registers[r].read_mask
           ));
    end
  end
endtask
