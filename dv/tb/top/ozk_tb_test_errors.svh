localparam int ERRORS_WATCHDOG = 6000;
localparam int ERRORS_STROBE_TIMEOUT = 3000;

// sequencer unwind bound, past the capture watchdog
localparam int UNWIND_LIMIT = 65536;

logic [31:0] job_irq;
logic [31:0] job_result;
logic [31:0] job_clocks;

// waits for o_irq with the job interrupts enabled, then reads and clears them
task automatic wait_job_irq(input string what, input int limit);
  longint unsigned deadline;
  deadline = cycle + longint'(limit);
  while (irq !== 1'b1 && cycle < deadline) @(posedge clk);
  if (irq !== 1'b1) fail($sformatf("%s: no interrupt within %0d clocks", what, limit));
  u_apb.read(REG_IRQ_STATUS, job_irq);
  u_apb.read(REG_JOB_STATUS, job_result);
  u_apb.read(REG_JOB_CLOCKS, job_clocks);
  u_apb.write(REG_IRQ_STATUS, 32'h3);
  if (job_result[0]) fail($sformatf("%s: JOB_STATUS.BUSY set after the interrupt", what));
endtask

task automatic expect_job_end(input string what, input err_e code);
  logic [31:0] expected;
  expected = code == ERR_NONE ? 32'h1 : 32'h2;
  if (job_irq != expected) begin
    fail($sformatf("%s: IRQ_STATUS 0x%08h, expected 0x%08h", what, job_irq, expected));
  end
  if (job_result[20:16] != code) begin
    fail($sformatf("%s: JOB_STATUS.RESULT %0d, expected %0d", what, job_result[20:16], code));
  end
endtask

// register reads during a job answer without wait states as well
task automatic job_phase(output phase_e phase);
  logic [31:0] status;
  u_apb.read(REG_JOB_STATUS, status);
  phase = phase_e'(status[15:12]);
  if (u_apb.last_waits != 0)
    fail($sformatf("JOB_STATUS read with %0d wait states", u_apb.last_waits));
endtask

// alignment of the plant's ORx delay, known or not
task automatic monitor_alignment(input int c, input bit known);
  u_apb.write(chain_reg(c, CH_ALIGN_DELAY), 32'(known) << 31 | 32'(2 * (ACT_LATENCY - 1) + 40));
  u_apb.write(chain_reg(c, CH_ALIGN_FRAC), 32'h0);
  u_apb.write(chain_reg(c, CH_ALIGN_GAIN_I), 32'h0004_0000);
  u_apb.write(chain_reg(c, CH_ALIGN_GAIN_Q), 32'h0);
endtask

// chain status fields in one word
function automatic logic [31:0] chain_word(sel_e live, int shadow, bank_state_e state0,
                                           bank_state_e state1, owner_e owner0, owner_e owner1);
  return 32'(live) | 32'(live) << 2 | 32'(state0) << 4 | 32'(state1) << 6 | 32'(owner0) << 8
      | 32'(owner1) << 10 | 32'(shadow) << 14;
endfunction

task automatic expect_chain(input string what, input int c, input logic [31:0] expected,
                            input logic [31:0] mask = 32'h0000_4FFF);
  logic [31:0] status;
  u_apb.read(chain_reg(c, CH_STATUS), status);
  if (u_apb.last_waits != 0)
    fail($sformatf("CH_STATUS read with %0d wait states", u_apb.last_waits));
  if ((status & mask) != (expected & mask)) begin
    fail($sformatf(
         "%s: CH%0d_STATUS 0x%08h, expected 0x%08h under mask 0x%08h",
         what,
         c,
         status,
         expected,
         mask
         ));
  end
endtask

function automatic logic [15:0] lut_address(int c, int branch, int node);
  return WIN_LUT_BASE + 16'(c * 'h1000 + branch * 'h100 + node * 4);
endfunction

// unity set, so that traffic through it equals its input
task automatic load_unity(input int c);
  for (int branch = 0; branch < BRANCH_COUNT; branch++) begin
    for (int node = 0; node < LUT_NODES; node++) begin
      u_apb.write(lut_address(c, branch, node), branch == 0 ? 32'h2000_0000 : 32'h0);
    end
  end
endtask

// traffic of the chain in its live set, compared pair by pair with its input
task automatic expect_passthrough(input string what, input int c);
  int compared;
  start_logs();
  repeat (400) @(posedge clk);
  stop_logs();
  compared = check_passthrough(c, ACT_LATENCY);
  if (compared < 300) fail($sformatf("%s: %0d pairs compared on chain %0d", what, compared, c));
endtask

// takes the log entries nobody specified, prints them, and drains them
task automatic note_log(input string what);
  logic [31:0] data;
  u_apb.read(REG_LOG_STATUS, data);
  if (data[4:0] == 0) begin
    $display("note: %s left no log entry", what);
    return;
  end
  for (int n = int'(data[4:0]); n > 0; n--) begin
    u_apb.read(REG_LOG_DATA, data);
    $display("note: %s logged code %0d chain %0d phase %0d", what, data[4:0], data[9:8],
             data[15:12]);
  end
endtask

// A REF_CAPTURE with the chain input stopped runs until its watchdog, and
// every request that meets it gets the outcome of the concurrent-request table.
task automatic stuck_ref_capture(input int c, input int other);
  phase_e phase;
  logic [15:0] ref_addr;
  logic [15:0] node_addr;

  driver[c].source = SOURCE_IDLE;
  u_apb.write(REG_CAP_WATCHDOG, 32'(ERRORS_WATCHDOG));
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_REF_CAPTURE));
  u_apb.idle(4);
  job_phase(phase);
  if (phase != PHASE_REF) fail($sformatf("waiting REF_CAPTURE shows phase %0d", phase));
  expect_read("JOB_STATUS of the waiting REF_CAPTURE", REG_JOB_STATUS,
              32'(phase) << 12 | 32'(c) << 8 | 32'(JOB_REF_CAPTURE) << 4 | 32'h1);
  expect_chain("REF_CAPTURE owns the chain", c, 32'h1 << 21, 32'h1 << 21);
  if (other != c) expect_chain("other chain during REF_CAPTURE", other, 32'h0, 32'h1 << 21);

  // commands
  refused_write(REG_JOB_CMD, 32'(other) << 4 | 32'(JOB_MONITOR), 4'hF, ERR_BUSY, 0, phase);
  refused_write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_IDENTIFY), 4'hF, ERR_BUSY, 0, phase);
  refused_write(REG_JOB_CMD, 32'h6, 4'hF, ERR_REFUSED_WRITE, 0, phase);

  // stores of the owned chain
  refused_write(chain_reg(c, CH_ALIGN_DELAY), 32'h8000_0010, 4'hF, ERR_OWNED_STORE, c, phase);
  refused_write(chain_reg(c, CH_ALIGN_STEP), 32'h0000_1000, 4'hF, ERR_OWNED_STORE, c, phase);
  refused_write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_0101, 4'hF, ERR_REFUSED_WRITE, c, phase);
  refused_write(chain_reg(c, CH_COEFF_MAP), 32'h0000_0080, 4'hF, ERR_REFUSED_WRITE, c, phase);
  refused_write(chain_reg(c, CH_CTRL), 32'h2, 4'hF, ERR_OWNED_STORE, c, phase);
  ref_addr = WIN_CAP_BASE + 16'h0040;
  refused_write(ref_addr, 32'h0000_1111, 4'hF, ERR_OWNED_STORE, 0, phase);
  refused_write(ref_addr, 32'h0000_1111, 4'b0011, ERR_REFUSED_WRITE, 0, phase);
  check_log(1'b0);

  // accepted meanwhile: parameters, the other chain, a shadow load that no job claims
  u_apb.write(REG_ILC_STEP, 32'h0000_1234);
  expect_read("ILC_STEP written during a job", REG_ILC_STEP, 32'h0000_1234);
  u_apb.write(REG_ILC_STEP, 32'h0000_2000);
  if (other != c) begin
    u_apb.write(chain_reg(other, CH_ALIGN_STEP), 32'h0000_1000);
    expect_read("other chain's CH_ALIGN_STEP", chain_reg(other, CH_ALIGN_STEP), 32'h0000_1000);
    u_apb.write(chain_reg(other, CH_ALIGN_STEP), 32'h0);
    u_apb.write(chain_reg(other, CH_BRANCH_CFG), 32'h0000_0101);
    expect_read("other chain's CH_BRANCH_CFG0", chain_reg(other, CH_BRANCH_CFG), 32'h0000_0101);
    u_apb.write(chain_reg(other, CH_BRANCH_CFG), 32'h0);
  end
  node_addr = lut_address(c, 0, 5);
  u_apb.write(node_addr, 32'h1234_5678);
  expect_read("shadow node loaded during REF_CAPTURE", node_addr, 32'h1234_5678);
  expect_chain("shadow loaded during REF_CAPTURE", c, chain_word(
               SEL_BYPASS, 0, BANK_LOADED, BANK_EMPTY, OWNER_APB, OWNER_NONE));

  // the watchdog ends the job
  wait_job_irq("REF_CAPTURE without input", ERRORS_WATCHDOG + UNWIND_LIMIT);
  expect_job_end("REF_CAPTURE without input", ERR_CAP_WATCHDOG);
  if (job_clocks < ERRORS_WATCHDOG || job_clocks > ERRORS_WATCHDOG + UNWIND_LIMIT) begin
    fail($sformatf(
         "REF_CAPTURE without input ended after %0d clocks, watchdog %0d",
         job_clocks,
         ERRORS_WATCHDOG
         ));
  end
  expected_log.push_back('{code: ERR_CAP_WATCHDOG, chain: 2'(c), phase: phase});
  check_log(1'b0);
  expect_chain("after the watchdog", c, chain_word(
               SEL_BYPASS, 0, BANK_LOADED, BANK_EMPTY, OWNER_APB, OWNER_NONE), 32'h003F_FFFF);
  driver[c].source = SOURCE_RANDOM;
  expect_passthrough("bypass after the watchdog", c);
  u_apb.write(chain_reg(c, CH_CTRL), 32'h2);
  expect_chain("after DISCARD", c, 32'h0, 32'h003F_FFFF);
endtask

task automatic test_errors();
  logic [31:0] status;
  logic [31:0] data;
  bit slverr;
  phase_e phase;
  int c;
  int other;
  int bank;
  longint unsigned armed_at;
  longint unsigned applied_at;

  c = 0;
  other = CHAINS - 1;
  foreach (driver[n]) begin
    driver[n].source = SOURCE_RANDOM;
    driver[n].amplitude = 8000;
  end
  u_apb.write(REG_IRQ_ENABLE, 32'h3);
  u_apb.write(chain_reg(c, CH_COEFF_MAP), 32'h0000_0080);
  u_apb.write(REG_ILC_CTRL, 32'h0000_A408);
  u_apb.write(REG_CAP_SETTLE, 32'd64);
  monitor_alignment(c, 1'b1);

  stuck_ref_capture(c, other);

  // a REF_CAPTURE load locks REF until a job uses it
  u_apb.write(REG_CAP_WATCHDOG, 32'h0010_0000);
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_REF_CAPTURE));
  wait_job_irq("REF_CAPTURE", 20000);
  expect_job_end("REF_CAPTURE", ERR_NONE);
  refused_write(WIN_CAP_BASE, 32'h0000_0100, 4'hF, ERR_OWNED_STORE, 0);
  check_log(1'b0);

  // shadow claims refused while an APB load waits
  load_unity(c);
  u_apb.write(REG_ILC_CTRL, 32'h0000_A448);
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_IDENTIFY) | 32'h100);
  wait_job_irq("IDENTIFY over an APB load", 2000);
  expect_job_end("IDENTIFY over an APB load", ERR_OWNED_STORE);
  expected_log.push_back('{code: ERR_OWNED_STORE, chain: 2'(c), phase: PHASE_REF});
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_TRACK));
  wait_job_irq("TRACK from bypass", 2000);
  expect_job_end("TRACK from bypass", ERR_NO_COMMITTED);
  expected_log.push_back('{code: ERR_NO_COMMITTED, chain: 2'(c), phase: PHASE_IDLE});
  check_log(1'b0);
  expect_chain("load kept", c, chain_word(
               SEL_BYPASS, 0, BANK_LOADED, BANK_EMPTY, OWNER_APB, OWNER_NONE));
  expect_read("loaded node kept", lut_address(c, 0, 63), 32'h2000_0000);

  // VERIFY adopts the load and, with a zero margin, commits it
  u_apb.write(REG_MARGIN, 32'h0);
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_VERIFY) | 32'h100);
  wait_job_irq("VERIFY of the unity load", 100000);
  expect_job_end("VERIFY of the unity load", ERR_NONE);
  check_log(1'b0);
  expect_chain("unity set committed", c, chain_word(
               SEL_BANK0, 1, BANK_COMMITTED, BANK_EMPTY, OWNER_NONE, OWNER_NONE),
               32'h003F_FFFF & ~(32'h1 << 14));
  expect_read("CH_CTRL with the unity set live", chain_reg(c, CH_CTRL), 32'h1);
  expect_passthrough("traffic through the unity set", c);
  u_apb.write(WIN_CAP_BASE, 32'h0000_0100);
  expect_read("REF written after its load was used", WIN_CAP_BASE, 32'h0000_0100);

  // datapath configuration with DPD enabled
  refused_write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_0001, 4'hF, ERR_REFUSED_WRITE, c);
  refused_write(chain_reg(c, CH_COEFF_MAP), 32'h0000_0080, 4'hF, ERR_REFUSED_WRITE, c);
  check_log(1'b0);

  // a disable armed with the slot strobes stopped, applied by the timeout
  u_apb.read(chain_reg(c, CH_STATUS), status);
  bank = int'(status[14]);
  u_apb.write(REG_STROBE_TIMEOUT, 32'(ERRORS_STROBE_TIMEOUT));
  driver[c].slot_pairs = 1 << 30;
  repeat (200) @(posedge clk);
  u_apb.write(chain_reg(c, CH_CTRL), 32'h0);
  armed_at = u_apb.last_done;
  expect_chain("disable armed", c, 32'h1 << 15, 32'h1 << 15);
  refused_write(lut_address(c, 0, 0), 32'h2000_0000, 4'hF, ERR_REFUSED_WRITE, c);
  refused_write(WIN_THETA_BASE + 16'(c * 'h200 + bank * 'h100), 32'h3F80_0000, 4'hF,
                ERR_REFUSED_WRITE, c);
  refused_write(chain_reg(c, CH_CTRL), 32'h2, 4'hF, ERR_REFUSED_WRITE, c);
  refused_write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_0001, 4'hF, ERR_REFUSED_WRITE, c);
  check_log(1'b0);
  expect_read("CH_CTRL with a disable armed", chain_reg(c, CH_CTRL), 32'h0);
  u_apb.write(chain_reg(c, CH_CTRL), 32'h1);
  expect_chain("enable held", c, 32'h3 << 19, 32'h3 << 19);
  expect_read("CH_CTRL with an enable held", chain_reg(c, CH_CTRL), 32'h1);
  u_apb.write(chain_reg(c, CH_CTRL), 32'h0);
  expect_chain("disable held", c, 32'h1 << 19, 32'h3 << 19);
  expect_read("CH_CTRL with a disable held", chain_reg(c, CH_CTRL), 32'h0);
  while (cycle < armed_at + ERRORS_STROBE_TIMEOUT / 2) @(posedge clk);
  expect_chain("before the timeout", c, 32'(SEL_BANK0), 32'h3);
  do begin
    u_apb.read(chain_reg(c, CH_STATUS), status);
  end while (status[1:0] != SEL_BYPASS && cycle < armed_at + 2 * ERRORS_STROBE_TIMEOUT);
  applied_at = cycle;
  if (status[1:0] != SEL_BYPASS) fail("armed disable not applied within twice the strobe timeout");
  if (applied_at < armed_at + ERRORS_STROBE_TIMEOUT) begin
    fail($sformatf(
         "armed disable applied %0d clocks after the write, before the strobe timeout",
         applied_at - armed_at
         ));
  end
  repeat (ACT_LATENCY + 8) @(posedge clk);
  expect_chain("after the timeout", c, chain_word(
               SEL_BYPASS, 0, BANK_COMMITTED, BANK_EMPTY, OWNER_NONE, OWNER_NONE), 32'h003F_BFFF);
  expect_read("CH_TIMEOUT_COUNT", chain_reg(c, CH_TIMEOUT_COUNT), 32'h1);
  expect_read("other chain's CH_TIMEOUT_COUNT", chain_reg(other, CH_TIMEOUT_COUNT),
              32'(other == c));
  expect_read("IRQ_STATUS after the timeout", REG_IRQ_STATUS, 32'h0);
  note_log("a change applied by the strobe timeout");
  u_apb.write(chain_reg(c, CH_TIMEOUT_COUNT), 32'hFFFF_FFFF);
  expect_read("CH_TIMEOUT_COUNT after a write", chain_reg(c, CH_TIMEOUT_COUNT), 32'h0);
  expect_passthrough("bypass after the timeout", c);

  // an enable at a strobe, no timeout counted
  driver[c].slot_pairs = 64;
  driver[c].slot_count = 0;
  u_apb.write(chain_reg(c, CH_CTRL), 32'h1);
  repeat (ERRORS_STROBE_TIMEOUT) @(posedge clk);
  expect_chain("enabled at a strobe", c, 32'(SEL_BANK0), 32'h3);
  expect_read("CH_TIMEOUT_COUNT after a strobe", chain_reg(c, CH_TIMEOUT_COUNT), 32'h0);

  // VERIFY owns its adopted load while its REF capture waits
  u_apb.read(chain_reg(c, CH_STATUS), status);
  bank = int'(status[14]);
  if (bank != 1) fail($sformatf("shadow bank %0d with bank 0 live", bank));
  u_apb.write(lut_address(c, 0, 7), 32'h2000_0000);
  driver[c].source = SOURCE_IDLE;
  u_apb.write(REG_CAP_WATCHDOG, 32'(ERRORS_WATCHDOG));
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_VERIFY));
  u_apb.idle(4);
  job_phase(phase);
  if (phase != PHASE_REF) fail($sformatf("waiting VERIFY shows phase %0d", phase));
  expect_chain("VERIFY owns the load", c, 32'(OWNER_JOB) << (8 + 2 * bank) | 32'h1 << 21,
               32'h3 << (8 + 2 * bank) | 32'h1 << 21);
  refused_write(lut_address(c, 0, 7), 32'h0, 4'hF, ERR_OWNED_STORE, c, phase);
  refused_write(lut_address(c, 0, 7), 32'h0, 4'b0001, ERR_REFUSED_WRITE, c, phase);
  refused_write(WIN_THETA_BASE + 16'(c * 'h200 + bank * 'h100), 32'h3F80_0000, 4'hF,
                ERR_OWNED_STORE, c, phase);
  refused_write(chain_reg(c, CH_CTRL), 32'h2, 4'hF, ERR_OWNED_STORE, c, phase);
  refused_write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_MONITOR), 4'hF, ERR_BUSY, 0, phase);
  check_log(1'b0);
  wait_job_irq("VERIFY without input", ERRORS_WATCHDOG + UNWIND_LIMIT);
  expect_job_end("VERIFY without input", ERR_CAP_WATCHDOG);
  expected_log.push_back('{code: ERR_CAP_WATCHDOG, chain: 2'(c), phase: phase});
  check_log(1'b0);
  expect_chain("live set kept after VERIFY failed", c, chain_word(
               SEL_BANK0, 1, BANK_COMMITTED, BANK_LOADED, OWNER_NONE, OWNER_NONE), 32'h002F_BFFF);
  driver[c].source = SOURCE_RANDOM;
  expect_passthrough("unity set live after VERIFY failed", c);

  // starts refused by state
  u_apb.write(chain_reg(c, CH_CTRL), 32'h3);
  expect_read("CH_CTRL", chain_reg(c, CH_CTRL), 32'h1);
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_VERIFY));
  wait_job_irq("VERIFY without a load", 2000);
  expect_job_end("VERIFY without a load", ERR_OWNED_STORE);
  expected_log.push_back('{code: ERR_OWNED_STORE, chain: 2'(c), phase: PHASE_REF});
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_IDENTIFY) | 32'h100);
  wait_job_irq("IDENTIFY with USE_REF and no REF", 2000);
  expect_job_end("IDENTIFY with USE_REF and no REF", ERR_NO_REF);
  expected_log.push_back('{code: ERR_NO_REF, chain: 2'(c), phase: PHASE_REF});
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_TRACK));
  wait_job_irq("TRACK of an APB set", 2000);
  expect_job_end("TRACK of an APB set", ERR_NO_COMMITTED);
  expected_log.push_back('{code: ERR_NO_COMMITTED, chain: 2'(c), phase: PHASE_IDLE});
  u_apb.write(chain_reg(c, CH_ALIGN_DELAY), 32'h0);
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_MONITOR));
  wait_job_irq("MONITOR without alignment", 2000);
  expect_job_end("MONITOR without alignment", ERR_NO_ALIGNMENT);
  expected_log.push_back('{code: ERR_NO_ALIGNMENT, chain: 2'(c), phase: PHASE_ALIGN});
  check_log(1'b0);
  expect_chain("live set kept after the refused starts", c, chain_word(
               SEL_BANK0, 1, BANK_COMMITTED, BANK_EMPTY, OWNER_NONE, OWNER_NONE), 32'h002F_BFFF);
  expect_passthrough("unity set live at the end", c);

  // The register description refuses an enable without a committed bank, and
  // the concurrent-request table holds one written during a job, so only
  // what happens is printed.
  driver[other].source = SOURCE_IDLE;
  u_apb.write(REG_JOB_CMD, 32'(other) << 4 | 32'(JOB_REF_CAPTURE));
  u_apb.idle(4);
  u_apb.access(1'b1, chain_reg(other, CH_CTRL), 32'h1, 4'hF, data, slverr);
  u_apb.read(chain_reg(other, CH_STATUS), status);
  $display(
      "note: DPD enable without a committed bank during a job answered PSLVERR %0d, CH_STATUS 0x%08h",
      slverr, status);
  u_apb.write(REG_JOB_CMD, 32'(JOB_ABORT));
  wait_job_irq("ABORT of the waiting REF_CAPTURE", 2000);
  expect_job_end("ABORT of the waiting REF_CAPTURE", ERR_ABORTED);
  u_apb.read(chain_reg(other, CH_STATUS), status);
  $display("note: after the job CH_STATUS 0x%08h", status);
  note_log("the enable without a committed bank during a job and the ABORT");
  driver[other].source = SOURCE_RANDOM;

  finish($sformatf(
         "watchdog, busy, owned-store, closed-window, held-enable, timeout and start refusals checked, timeout applied %0d clocks after the disable",
         applied_at - armed_at
         ));
endtask
