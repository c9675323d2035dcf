typedef struct packed {
  logic [4:0] code;
  logic [1:0] chain;
  logic [3:0] phase;
} log_entry_t;

log_entry_t expected_log[$];

function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                      logic [3:0] strobe);
  logic [31:0] result;
  for (int b = 0; b < 4; b++) begin
    result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
  end
  return result;
endfunction

task automatic expect_read(string name, logic [15:0] addr, logic [31:0] expected,
                           logic [31:0] mask = 32'hFFFF_FFFF);
  logic [31:0] data;
  u_apb.read(addr, data);
  if ((data & mask) !== (expected & mask)) begin
    fail($sformatf(
         "%s at 0x%04h reads 0x%08h, expected 0x%08h", name, addr, data & mask, expected & mask));
  end
endtask

// a refused write, which the log must show
task automatic refused_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe, err_e code,
                             int chain);
  u_apb.write(addr, data, strobe, 1'b1);
  expected_log.push_back('{code: code, chain: 2'(chain), phase: PHASE_IDLE});
endtask

// drains the log and compares it with the refusals made so far
task automatic check_log(bit overflow);
  logic [31:0] data;
  int count;
  u_apb.read(REG_LOG_STATUS, data);
  count = expected_log.size() > 16 ? 16 : expected_log.size();
  if (data[4:0] != 5'(count) || data[8] != overflow) begin
    fail($sformatf("LOG_STATUS 0x%08h, expected count %0d overflow %0d", data, count, overflow));
  end
  for (int n = 0; n < count; n++) begin
    u_apb.read(REG_LOG_DATA, data);
    if (data[31] != 1'b1 || data[4:0] != expected_log[n].code || data[9:8] != expected_log[n].chain
          || data[15:12] != expected_log[n].phase) begin
      fail($sformatf(
           "log entry %0d reads 0x%08h, expected code %0d chain %0d phase %0d valid",
           n,
           data,
           expected_log[n].code,
           expected_log[n].chain,
           expected_log[n].phase
           ));
    end
  end
  u_apb.read(REG_LOG_DATA, data);
  if (data != 0) fail($sformatf("LOG_DATA of an empty log reads 0x%08h", data));
  expected_log.delete();
endtask

task automatic test_regs();
  logic [31:0] data;
  logic [31:0] expected;
  logic [15:0] holes[$];
  int checked;
  int exercised;
  int unmapped;

  build_register_table();

  // identity, with the low address bits ignored
  for (int offset = 0; offset < 4; offset++) expect_read("ID", REG_ID + 16'(offset), ID_VALUE);
  expect_read("BUILD", REG_BUILD, BUILD_VALUE);

  check_reset_values(checked);
  if (irq !== 1'b0) fail("o_irq is high after reset");
  if (orx_sel !== 2'd0) fail($sformatf("o_orx_sel is %0d after reset", orx_sel));

  // write and read back, full and partial strobes, then back to reset
  exercised = 0;
  foreach (registers[r]) begin
    if (registers[r].access != ACCESS_RW || registers[r].first == registers[r].second) continue;
    u_apb.write(registers[r].addr, registers[r].first);
    expected = registers[r].first;
    expect_read(registers[r].name, registers[r].addr, expected, registers[r].read_mask);
    u_apb.write(registers[r].addr, registers[r].second, 4'b0101);
    expected = merge(expected, registers[r].second, 4'b0101);
    expect_read(registers[r].name, registers[r].addr, expected, registers[r].read_mask);
    if (registers[r].addr == REG_CAP_CTRL && orx_sel !== expected[1:0]) begin
      fail($sformatf("o_orx_sel is %0d with ORX_SELECT %0d", orx_sel, expected[1:0]));
    end
    u_apb.write(registers[r].addr, registers[r].second, 4'b1010);
    expected = merge(expected, registers[r].second, 4'b1010);
    expect_read(registers[r].name, registers[r].addr, expected, registers[r].read_mask);
    u_apb.write(registers[r].addr, 32'hFFFF_FFFF, 4'b0000);
    expect_read(registers[r].name, registers[r].addr, expected, registers[r].read_mask);
    u_apb.write(registers[r].addr, registers[r].reset);
    expect_read(registers[r].name, registers[r].addr, registers[r].reset, registers[r].read_mask);
    exercised++;
  end
  if (orx_sel !== 2'd0) fail($sformatf("o_orx_sel is %0d after CAP_CTRL went back to 0", orx_sel));

  // coefficient map, byte 0 only, since the word layout of the array is not fixed here
  for (int c = 0; c < CHAINS; c++) begin
    u_apb.read(chain_reg(c, CH_COEFF_MAP), data);
    if (data[7:0] != 0)
      fail($sformatf("CH%0d_COEFF_MAP byte 0 reads 0x%02h after reset", c, data[7:0]));
    expected = merge(data, 32'h0000_00A0 | 32'(BRANCH_COUNT - 1), 4'b0001);
    u_apb.write(chain_reg(c, CH_COEFF_MAP), expected, 4'b0001);
    expect_read($sformatf("CH%0d_COEFF_MAP", c), chain_reg(c, CH_COEFF_MAP), expected);
    u_apb.write(chain_reg(c, CH_COEFF_MAP), 32'h0, 4'b0001);
  end

  // refused writes, each logged with its code
  refused_write(REG_ID, 32'h1234_5678, 4'hF, ERR_REFUSED_WRITE, 0);
  expect_read("ID", REG_ID, ID_VALUE);
  refused_write(REG_ILC_CTRL, 32'h0000_D700, 4'hF, ERR_REFUSED_WRITE, 0);
  refused_write(REG_ILC_CTRL, 32'h0000_9408, 4'hF, ERR_REFUSED_WRITE, 0);
  refused_write(REG_ILC_CTRL, 32'h0000_D400, 4'h1, ERR_REFUSED_WRITE, 0);
  expect_read("ILC_CTRL", REG_ILC_CTRL, 32'h0000_D408);
  refused_write(REG_CAP_WINDOW_PAGE, 32'h5, 4'hF, ERR_REFUSED_WRITE, 0);
  refused_write(REG_JOB_CMD, 32'h6, 4'hF, ERR_REFUSED_WRITE, 0);
  for (int c = 0; c < CHAINS; c++) begin
    refused_write(chain_reg(c, CH_CTRL), 32'h1, 4'hF, ERR_NO_COMMITTED, c);
    expect_read($sformatf("CH%0d_CTRL", c), chain_reg(c, CH_CTRL), 32'h0);
    expect_read($sformatf("CH%0d_STATUS", c), chain_reg(c, CH_STATUS), 32'h0);
    refused_write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_0808, 4'hF, ERR_REFUSED_WRITE, c);
    expect_read($sformatf("CH%0d_BRANCH_CFG0", c), chain_reg(c, CH_BRANCH_CFG), 32'h0);
  end
  u_apb.write(REG_JOB_CMD, 32'(JOB_ABORT));
  expect_read("JOB_STATUS", REG_JOB_STATUS, 32'h0);
  check_log(1'b0);

  // DISCARD of an APB load acts only with byte 0 strobed
  for (int c = 0; c < CHAINS; c++) begin
    string name;
    name = $sformatf("CH%0d_STATUS", c);
    u_apb.write(WIN_LUT_BASE + 16'(c * 'h1000), 32'h2000_0000);
    expect_read({name, " after a LUT load"}, chain_reg(c, CH_STATUS), 32'h0000_0110);
    u_apb.write(chain_reg(c, CH_CTRL), 32'h0000_0002, 4'b1110);
    expect_read({name, " after DISCARD without its byte"}, chain_reg(c, CH_STATUS), 32'h0000_0110);
    u_apb.write(chain_reg(c, CH_CTRL), 32'h0000_0002, 4'b0001);
    expect_read({name, " after DISCARD"}, chain_reg(c, CH_STATUS), 32'h0);
  end
  check_log(1'b0);

  // unmapped reads return zero unlogged, unmapped writes fill the log past its end
  unmapped_addresses(holes);
  foreach (holes[h]) begin
    u_apb.read(holes[h], data, 1'b1);
    if (data != 0) fail($sformatf("unmapped read 0x%04h returns 0x%08h", holes[h], data));
  end
  expect_read("LOG_STATUS", REG_LOG_STATUS, 32'h0);
  u_apb.write(REG_IRQ_ENABLE, 32'h8);
  foreach (holes[h]) refused_write(holes[h], 32'hFFFF_FFFF, 4'hF, ERR_REFUSED_WRITE, 0);
  unmapped = holes.size();
  if (unmapped <= 16) fail("too few unmapped addresses to overflow the log");
  expect_read("IRQ_STATUS", REG_IRQ_STATUS, 32'h1 << IRQ_LOG_OVERFLOW);
  if (irq !== 1'b1) fail("o_irq is low with LOG_OVERFLOW set and enabled");
  check_log(1'b1);
  u_apb.write(REG_LOG_STATUS, 32'h100);
  u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_LOG_OVERFLOW);
  expect_read("LOG_STATUS", REG_LOG_STATUS, 32'h0);
  expect_read("IRQ_STATUS", REG_IRQ_STATUS, 32'h0);
  @(posedge clk);
  if (irq !== 1'b0) fail("o_irq stays high after IRQ_STATUS was cleared");
  u_apb.write(REG_IRQ_ENABLE, 32'h0);

  finish($sformatf(
         "%0d registers at reset values, %0d written and read back with PSTRB, %0d unmapped addresses answer PSLVERR, log overflow seen, worst wait %0d",
         checked,
         exercised,
         unmapped,
         u_apb.worst_waits
         ));
endtask
