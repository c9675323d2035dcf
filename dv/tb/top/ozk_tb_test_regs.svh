task automatic check_log_if_full();
  if (expected_log.size() >= 12) check_log(1'b0);
endtask

// Writes with each single byte strobe, all, none and two random strobes,
// each with random data, and reads the word back whole, so reserved bits
// must read zero. The word is written back to its reset value at the end.
task automatic exercise_word(input register_t word, inout int accepted, inout int refused);
  logic [31:0] value;
  logic [31:0] data;
  logic [31:0] merged;
  logic [3:0] strobe;
  err_e code;
  logic [31:0] kept;

  kept  = word.ro_mask | word.w1c_mask | word.wc_mask;
  value = word.reset & word.read_mask;
  for (int n = 0; n < 8; n++) begin
    strobe = n < 4 ? 4'(1 << n) : n == 4 ? 4'hF : n == 5 ? 4'h0 : 4'($urandom);
    data   = $urandom;
    merged = merge(value, data, strobe);
    code   = write_outcome(word, merged, strobe);
    if (code != ERR_NONE) begin
      refused_write(word.addr, data, strobe, code, word.chain);
      refused++;
    end else begin
      u_apb.write(word.addr, data, strobe);
      if (u_apb.last_waits != 0)
        fail($sformatf("%s write: %0d wait states", word.name, u_apb.last_waits));
      value = (merged & word.rw_mask) | (value & kept);
      accepted++;
    end
    if (word.register_name != "LOG_DATA") begin
      expect_read($sformatf("%s after 0x%08h strobe %b", word.name, data, strobe), word.addr,
                  value);
    end
    if (word.register_name == "CAP_CTRL" && orx_sel !== value[1:0]) begin
      fail($sformatf("o_orx_sel is %0d with ORX_SELECT %0d", orx_sel, value[1:0]));
    end
    if (irq !== 1'b0) fail($sformatf("o_irq high after a write of %s", word.name));
    check_log_if_full();
  end
  if (word.access != ACCESS_RO) begin
    u_apb.write(word.addr, word.reset);
    expect_read({word.name, " written back"}, word.addr, word.reset & word.read_mask);
  end
endtask

// JOB_CMD: the command acts only with its byte strobed, unlisted codes and
// absent chains are refused, ABORT without a job changes nothing
task automatic check_job_command();
  logic [31:0] data;
  logic [31:0] unused;
  bit slverr;

  u_apb.access(1'b1, REG_JOB_CMD, 32'(JOB_REF_CAPTURE), 4'b1110, unused, slverr);
  u_apb.idle(16);
  expect_read("JOB_STATUS after JOB_CMD without byte 0", REG_JOB_STATUS, 32'h0);
  expect_read("IRQ_STATUS after JOB_CMD without byte 0", REG_IRQ_STATUS, 32'h0);
  u_apb.read(REG_LOG_STATUS, data);
  if (slverr || data[4:0] != 0) begin
    $display("note: JOB_CMD without byte 0 strobed answered PSLVERR %0d and left %0d log entries",
             slverr, data[4:0]);
    for (int n = 0; n < int'(data[4:0]); n++) u_apb.read(REG_LOG_DATA, unused);
  end

  refused_write(REG_JOB_CMD, 32'h0, 4'hF, ERR_REFUSED_WRITE, 0);
  refused_write(REG_JOB_CMD, 32'h6, 4'hF, ERR_REFUSED_WRITE, 0);
  for (int c = CHAINS; c < MAX_CHAINS; c++) begin
    refused_write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_MONITOR), 4'hF, ERR_REFUSED_WRITE, 0);
  end
  u_apb.write(REG_JOB_CMD, 32'(MAX_CHAINS - 1) << 4 | 32'(JOB_ABORT));
  u_apb.idle(16);
  expect_read("JOB_STATUS after ABORT without a job", REG_JOB_STATUS, 32'h0);
  expect_read("IRQ_STATUS after ABORT without a job", REG_IRQ_STATUS, 32'h0);
  check_log(1'b0);
endtask

task automatic check_window_waits(string what, int waits, int low, int high);
  if (waits < low || waits > high) begin
    fail($sformatf("%s: %0d wait states, expected %0d to %0d", what, waits, low, high));
  end
endtask

// theta and shadow LUT windows of one chain at idle, with an empty shadow bank
task automatic check_bank_windows(input int c, inout int worst_read);
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] word;
  logic [15:0] theta_addr;
  logic [15:0] other_addr;
  logic [15:0] lut_addr;
  int shadow;
  string name;

  name = $sformatf("CH%0d", c);
  u_apb.read(chain_reg(c, CH_STATUS), status);
  shadow = int'(status[14]);
  theta_addr = WIN_THETA_BASE +
      16'(c * 'h200 + shadow * 'h100 + $urandom_range(COEFFS - 1) * 8 + $urandom_range(1) * 4);
  other_addr = theta_addr ^ 16'h0100;
  lut_addr = WIN_LUT_BASE + 16
      '(c * 'h1000 + $urandom_range(BRANCH_COUNT - 1) * 'h100 + $urandom_range(LUT_NODES - 1) * 4);

  // empty banks read zero
  u_apb.read(theta_addr, data);
  check_window_waits({name, " theta read"}, u_apb.last_waits, 2, 2);
  if (data != 0)
    fail($sformatf("%s theta 0x%04h of an empty bank reads 0x%08h", name, theta_addr, data));
  u_apb.read(lut_addr, data);
  check_window_waits({name, " LUT read"}, u_apb.last_waits, 2, 2);
  if (data != 0)
    fail($sformatf("%s LUT 0x%04h of an empty bank reads 0x%08h", name, lut_addr, data));

  // theta into the shadow bank, then refusals
  word = $urandom;
  u_apb.write(theta_addr, word);
  check_window_waits({name, " theta write"}, u_apb.last_waits, 0, 0);
  expect_read({name, " theta"}, theta_addr, word);
  check_window_waits({name, " theta read"}, u_apb.last_waits, 2, 2);
  if (u_apb.last_waits > worst_read) worst_read = u_apb.last_waits;
  refused_write(other_addr, ~word, 4'hF, ERR_REFUSED_WRITE, c);
  expect_read({name, " theta of the other bank"}, other_addr, 32'h0);
  refused_write(theta_addr, ~word, 4'b0111, ERR_REFUSED_WRITE, c);
  expect_read({name, " theta after a partial write"}, theta_addr, word);
  expect_read({name, "_STATUS after a theta load"}, chain_reg(c, CH_STATUS),
              32'(shadow) << 14 | 32'(BANK_LOADED) << (4 + 2 * shadow)
              | 32'(OWNER_APB) << (8 + 2 * shadow));

  // shadow LUT node
  word = $urandom;
  u_apb.write(lut_addr, word);
  check_window_waits({name, " LUT write"}, u_apb.last_waits, 0, 0);
  expect_read({name, " LUT node"}, lut_addr, word);
  check_window_waits({name, " LUT read"}, u_apb.last_waits, 2, 2);
  refused_write(lut_addr, ~word, 4'b1100, ERR_REFUSED_WRITE, c);
  expect_read({name, " LUT node after a partial write"}, lut_addr, word);

  // discard acts only with its byte strobed, then empties the bank again
  u_apb.write(chain_reg(c, CH_CTRL), 32'h2, 4'b1110);
  expect_read({name, "_STATUS after DISCARD without its byte"}, chain_reg(c, CH_STATUS),
              32'(shadow) << 14 | 32'(BANK_LOADED) << (4 + 2 * shadow)
              | 32'(OWNER_APB) << (8 + 2 * shadow));
  u_apb.write(chain_reg(c, CH_CTRL), 32'h2);
  expect_read({name, "_STATUS after DISCARD"}, chain_reg(c, CH_STATUS), 32'(shadow) << 14);
  expect_read({name, " theta after DISCARD"}, theta_addr, 32'h0);
  expect_read({name, " LUT node after DISCARD"}, lut_addr, 32'h0);
  check_log(1'b0);
endtask

// capture window: REF round trip on both pages, refusals elsewhere
task automatic check_capture_window(inout int worst_read, inout int worst_write);
  int index[2];
  logic [31:0] values[2][2];
  logic [15:0] addr;
  logic [31:0] data;

  index[0] = $urandom_range(4095);
  index[1] = index[0] + 4096;
  for (int s = 0; s < 2; s++) begin
    u_apb.write(REG_CAP_WINDOW_PAGE, {23'h0, 1'(s), 5'h0, 3'(CAP_MEM_REF)});
    for (int part = 0; part < 2; part++) begin
      values[s][part] = $urandom;
      addr = WIN_CAP_BASE + 16'((index[s] % 4096) * 8 + part * 4);
      u_apb.write(addr, values[s][part]);
      check_window_waits("REF write", u_apb.last_waits, CAP_RD_LATENCY + 3, 25);
      if (u_apb.last_waits > worst_write) worst_write = u_apb.last_waits;
    end
  end
  for (int s = 0; s < 2; s++) begin
    u_apb.write(REG_CAP_WINDOW_PAGE, {23'h0, 1'(s), 5'h0, 3'(CAP_MEM_REF)});
    for (int part = 0; part < 2; part++) begin
      addr = WIN_CAP_BASE + 16'((index[s] % 4096) * 8 + part * 4);
      expect_read($sformatf("REF sample %0d part %0d", index[s], part), addr, 32'($signed(
                  values[s][part][15:0])));
      check_window_waits("capture read", u_apb.last_waits, CAP_RD_LATENCY + 2, 14);
      if (u_apb.last_waits > worst_read) worst_read = u_apb.last_waits;
    end
  end
  addr = WIN_CAP_BASE + 16'((index[1] % 4096) * 8);
  refused_write(addr, ~values[1][0], 4'b0011, ERR_REFUSED_WRITE, 0);
  expect_read("REF after a partial write", addr, 32'($signed(values[1][0][15:0])));
  for (int mem = int'(CAP_MEM_PLAY0); mem <= int'(CAP_MEM_OBS1); mem++) begin
    u_apb.write(REG_CAP_WINDOW_PAGE, 32'(mem));
    u_apb.read(addr, data);
    check_window_waits($sformatf("capture read of memory %0d", mem), u_apb.last_waits,
                       CAP_RD_LATENCY + 2, 14);
    refused_write(addr, 32'h0000_1234, 4'hF, ERR_REFUSED_WRITE, 0);
  end
  u_apb.write(REG_CAP_WINDOW_PAGE, 32'h0);
  check_log(1'b0);
endtask

task automatic test_regs();
  logic [31:0] data;
  logic [15:0] holes[$];
  int checked;
  int accepted;
  int refused;
  int unmapped_written;
  int worst_bank_read;
  int worst_capture_read;
  int worst_capture_write;

  build_register_table();

  // identity, with the low address bits ignored
  for (int offset = 0; offset < 4; offset++) expect_read("ID", REG_ID + 16'(offset), ID_VALUE);
  expect_read("BUILD", REG_BUILD, BUILD_VALUE);

  check_reset_values(checked);
  if (irq !== 1'b0) fail("o_irq is high after reset");
  if (orx_sel !== 2'd0) fail($sformatf("o_orx_sel is %0d after reset", orx_sel));

  // every word with every strobe
  accepted = 0;
  refused  = 0;
  foreach (registers[r]) begin
    if (registers[r].register_name == "JOB_CMD") continue;

    // LOG_STATUS.COUNT shows the refusals made so far
    if (registers[r].register_name == "LOG_STATUS") check_log(1'b0);
    exercise_word(registers[r], accepted, refused);
  end
  check_log(1'b0);
  if (orx_sel !== 2'd0) fail($sformatf("o_orx_sel is %0d after CAP_CTRL went back to 0", orx_sel));

  // refusals named in the register notes
  refused_write(REG_ILC_CTRL, 32'h0000_D700, 4'hF, ERR_REFUSED_WRITE, 0);
  refused_write(REG_ILC_CTRL, 32'h0000_9408, 4'hF, ERR_REFUSED_WRITE, 0);
  refused_write(REG_ILC_CTRL, 32'h0000_E408, 4'hF, ERR_REFUSED_WRITE, 0);
  refused_write(REG_ILC_CTRL, 32'h0000_D400, 4'h1, ERR_REFUSED_WRITE, 0);
  expect_read("ILC_CTRL", REG_ILC_CTRL, 32'h0000_D408);
  refused_write(REG_CAP_WINDOW_PAGE, 32'h5, 4'hF, ERR_REFUSED_WRITE, 0);
  refused_write(REG_CAP_SEARCH_WINDOW, 32'h0000_0001, 4'hF, ERR_REFUSED_WRITE, 0);
  refused_write(REG_CAP_SEARCH_WINDOW, 32'h0101_0001, 4'hF, ERR_REFUSED_WRITE, 0);
  u_apb.write(REG_CAP_SEARCH_WINDOW, 32'h0100_03FF);
  expect_read("CAP_SEARCH_WINDOW with 256 lags", REG_CAP_SEARCH_WINDOW, 32'h0100_03FF);
  u_apb.write(REG_CAP_SEARCH_WINDOW, 32'h0080_0001);
  if (CHAINS < MAX_CHAINS) refused_write(REG_CAP_CTRL, 32'(CHAINS), 4'hF, ERR_REFUSED_WRITE, 0);
  for (int c = 0; c < CHAINS; c++) begin
    refused_write(chain_reg(c, CH_CTRL), 32'h1, 4'hF, ERR_NO_COMMITTED, c);
    expect_read($sformatf("CH%0d_STATUS", c), chain_reg(c, CH_STATUS), 32'h0);
    refused_write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_0808, 4'hF, ERR_REFUSED_WRITE, c);

    // delay and lag at their limit of 15, each with the other at 0
    u_apb.write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_000F);
    expect_read($sformatf("CH%0d_BRANCH_CFG0 with delay 15", c), chain_reg(c, CH_BRANCH_CFG), 32'h0000_000F);
    u_apb.write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_0F00);
    expect_read($sformatf("CH%0d_BRANCH_CFG0 with lag 15", c), chain_reg(c, CH_BRANCH_CFG), 32'h0000_0F00);
    u_apb.write(chain_reg(c, CH_BRANCH_CFG), 32'h0);
    refused_write(chain_reg(c, CH_COEFF_MAP), 32'h8000_0000 | 32'(BRANCH_COUNT) << 24, 4'hF,
                  ERR_REFUSED_WRITE, c);
    u_apb.write(chain_reg(c, CH_COEFF_MAP), 32'(BRANCH_COUNT - 1) | 32'h0F00_00F0);
    expect_read($sformatf("CH%0d_COEFF_MAP0", c), chain_reg(c, CH_COEFF_MAP),
                32'(BRANCH_COUNT - 1) | 32'h0F00_00F0);
    u_apb.write(chain_reg(c, CH_COEFF_MAP), 32'h0);
    check_log_if_full();
  end
  check_log(1'b0);
  check_job_command();

  // windows
  worst_bank_read = 0;
  worst_capture_read = 0;
  worst_capture_write = 0;
  for (int c = 0; c < CHAINS; c++) check_bank_windows(c, worst_bank_read);
  check_capture_window(worst_capture_read, worst_capture_write);

  // unmapped reads return zero unlogged, a quarter of them are also written
  unmapped_addresses(holes);
  foreach (holes[h]) begin
    u_apb.read(holes[h], data, 1'b1);
    if (data != 0) fail($sformatf("unmapped read 0x%04h returns 0x%08h", holes[h], data));
  end
  expect_read("LOG_STATUS after unmapped reads", REG_LOG_STATUS, 32'h0);
  unmapped_written = 0;
  for (int h = 0; h < holes.size(); h += 4) begin
    refused_write(holes[h], $urandom, 4'($urandom), ERR_REFUSED_WRITE, 0);
    unmapped_written++;
    check_log_if_full();
  end
  check_log(1'b0);

  // log overflow, its status bits and their clearing
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_LOG_OVERFLOW);
  for (int h = 0; h < 20; h++) refused_write(holes[h], 32'hFFFF_FFFF, 4'hF, ERR_REFUSED_WRITE, 0);
  expect_read("IRQ_STATUS", REG_IRQ_STATUS, 32'h1 << IRQ_LOG_OVERFLOW);
  if (irq !== 1'b1) fail("o_irq is low with LOG_OVERFLOW set and enabled");
  check_log(1'b1);
  u_apb.write(REG_LOG_STATUS, 32'h100, 4'b1101);
  u_apb.write(REG_LOG_STATUS, 32'h0);
  expect_read("LOG_STATUS after writes that clear nothing", REG_LOG_STATUS, 32'h100);
  u_apb.write(REG_LOG_STATUS, 32'h100, 4'b0010);
  expect_read("LOG_STATUS", REG_LOG_STATUS, 32'h0);
  u_apb.write(REG_IRQ_STATUS, 32'hF, 4'b1110);
  expect_read("IRQ_STATUS after a write without byte 0", REG_IRQ_STATUS, 32'h1 << IRQ_LOG_OVERFLOW);
  u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_LOG_OVERFLOW);
  expect_read("IRQ_STATUS", REG_IRQ_STATUS, 32'h0);
  @(posedge clk);
  if (irq !== 1'b0) fail("o_irq stays high after IRQ_STATUS was cleared");
  u_apb.write(REG_IRQ_ENABLE, 32'h0);

  finish($sformatf(
         {
           "%0d words at reset values, %0d writes accepted and %0d refused with PSLVERR and logged, ",
           "%0d unmapped addresses read and %0d written, log overflow seen, window waits: bank read ",
           "%0d, capture read %0d, capture write %0d"
         },
         checked,
         accepted,
         refused,
         holes.size(),
         unmapped_written,
         worst_bank_read,
         worst_capture_read,
         worst_capture_write
         ));
endtask
