localparam logic [31:0] FP32_ZERO = 32'h0000_0000;
localparam logic [31:0] FP32_HUGE = 32'h7149_F2CA;

// polls IRQ_STATUS until every bit of bits is set
task automatic wait_irq_status(input logic [3:0] bits, input int limit, input string what);
  logic [31:0] status;
  longint unsigned deadline;
  deadline = cycle + longint'(limit);
  forever begin
    u_apb.read(REG_IRQ_STATUS, status);
    if ((status[3:0] & bits) == bits) return;
    if (cycle >= deadline) begin
      fail($sformatf(
           "%s: IRQ_STATUS 0x%08h after %0d clocks, expected bits %b", what, status, limit, bits));
      return;
    end
  end
endtask

task automatic expect_irq(input string what, input logic [3:0] status, input bit level);
  logic [31:0] data;
  u_apb.read(REG_IRQ_STATUS, data);
  if (data !== 32'(status)) begin
    fail($sformatf("%s: IRQ_STATUS 0x%08h, expected 0x%08h", what, data, 32'(status)));
  end
  if (irq !== level) fail($sformatf("%s: o_irq %b, expected %b", what, irq, level));
endtask

// one event of a source: 0 job done, 1 job error, 2 NMSE alarm, 3 log overflow
int irq_refusals;

task automatic raise_source(input int source, input int c, output logic [3:0] raised);
  logic [31:0] status;
  case (source)
    IRQ_JOB_DONE: begin
      u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_REF_CAPTURE));
      raised = 4'b0001;
      wait_irq_status(raised, 20000, "REF_CAPTURE");
      u_apb.read(REG_JOB_STATUS, status);
      if (status[0] || status[20:16] != ERR_NONE)
        fail($sformatf("REF_CAPTURE JOB_STATUS 0x%08h", status));
    end
    IRQ_JOB_ERROR: begin
      monitor_alignment(c, 1'b0);
      u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_MONITOR));
      raised = 4'b0010;
      wait_irq_status(raised, 2000, "MONITOR without alignment");
      u_apb.read(REG_JOB_STATUS, status);
      if (status[0] || status[20:16] != ERR_NO_ALIGNMENT) begin
        fail($sformatf("MONITOR without alignment: JOB_STATUS 0x%08h", status));
      end
      expected_log.push_back('{code: ERR_NO_ALIGNMENT, chain: 2'(c), phase: PHASE_ALIGN});
    end
    IRQ_NMSE_ALARM: begin
      monitor_alignment(c, 1'b1);
      u_apb.write(REG_NMSE_ALARM, FP32_ZERO);
      u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_MONITOR));
      raised = 4'b0101;
      wait_irq_status(4'b0001, 50000, "MONITOR with NMSE_ALARM at zero");
      u_apb.read(REG_JOB_STATUS, status);
      if (status[0] || status[20:16] != ERR_NONE)
        fail($sformatf("MONITOR JOB_STATUS 0x%08h", status));
    end
    default: begin
      // the log holds 16, so the 17th refusal since the last drain overflows
      raised = 4'b1000;
      do begin
        refused_write(16'h0008, 32'h0, 4'hF, ERR_REFUSED_WRITE, 0);
        irq_refusals++;
      end while (irq_refusals < 17);
      wait_irq_status(raised, 100, "log overflow");
    end
  endcase
endtask

task automatic test_irq();
  logic [3:0] raised;
  logic [3:0] others;
  logic [3:0] source_bit;
  logic [31:0] live_err;
  logic [31:0] live_ref;
  int c;
  string name;
  string names[4] = '{"JOB_DONE", "JOB_ERROR", "NMSE_ALARM", "LOG_OVERFLOW"};

  c = CHAINS - 1;
  irq_refusals = 0;
  foreach (driver[n]) begin
    driver[n].source = SOURCE_RANDOM;
    driver[n].amplitude = 8000;
  end
  u_apb.write(REG_ILC_CTRL, 32'h0000_A408);
  u_apb.write(REG_CAP_SETTLE, 32'd64);

  // a MONITOR under a threshold it cannot exceed raises no alarm
  monitor_alignment(c, 1'b1);
  u_apb.write(REG_NMSE_ALARM, FP32_HUGE);
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_MONITOR));
  wait_irq_status(4'b0001, 50000, "MONITOR with a huge NMSE_ALARM");
  u_apb.read(chain_reg(c, CH_NMSE_LIVE_ERR), live_err);
  u_apb.read(chain_reg(c, CH_NMSE_LIVE_REF), live_ref);
  if (fp32_value(live_ref) <= 0.0) fail($sformatf("MONITOR reference norm 0x%08h", live_ref));
  expect_irq("MONITOR under a huge NMSE_ALARM", 4'b0001, 1'b0);
  u_apb.write(REG_IRQ_STATUS, 32'h1);

  foreach (names[source]) begin
    name = names[source];
    source_bit = 4'(1 << source);

    // raised while masked, with every source enabled that this event leaves clear
    raise_source(source, c, raised);
    others = ~raised;
    u_apb.write(REG_IRQ_ENABLE, 32'(others));
    expect_irq({name, " masked"}, raised, 1'b0);
    if (raised != source_bit) begin
      u_apb.write(REG_IRQ_STATUS, 32'(raised & ~source_bit));
      expect_irq({name, " alone"}, source_bit, 1'b0);
    end

    // unmasked, masked again, and cleared only by a strobed one
    u_apb.write(REG_IRQ_ENABLE, 32'(source_bit));
    expect_irq({name, " enabled"}, source_bit, 1'b1);
    u_apb.write(REG_IRQ_ENABLE, 32'hF & ~32'(source_bit));
    expect_irq({name, " disabled"}, source_bit, 1'b0);
    u_apb.write(REG_IRQ_ENABLE, 32'hF);
    expect_irq({name, " all enabled"}, source_bit, 1'b1);
    u_apb.write(REG_IRQ_STATUS, 32'hF, 4'b1110);
    expect_irq({name, " after a clear without byte 0"}, source_bit, 1'b1);
    u_apb.write(REG_IRQ_STATUS, 32'hF & ~32'(source_bit));
    expect_irq({name, " after a clear of the other bits"}, source_bit, 1'b1);
    u_apb.write(REG_IRQ_STATUS, 32'(source_bit));
    expect_irq({name, " cleared"}, 4'b0000, 1'b0);

    // set again while enabled
    u_apb.write(REG_IRQ_ENABLE, 32'(source_bit));
    if (source == IRQ_LOG_OVERFLOW) irq_refusals = 16;
    raise_source(source, c, raised);
    if (irq !== 1'b1) fail({name, ": o_irq low after the source was raised while enabled"});
    u_apb.write(REG_IRQ_STATUS, 32'(raised));
    expect_irq({name, " cleared again"}, 4'b0000, 1'b0);
    u_apb.write(REG_IRQ_ENABLE, 32'h0);
  end

  // the log holds the two refused MONITOR jobs and the first 14 refused writes
  while (expected_log.size() > 16) void'(expected_log.pop_back());
  check_log(1'b1);
  u_apb.write(REG_LOG_STATUS, 32'h100);
  expect_read("LOG_STATUS", REG_LOG_STATUS, 32'h0);

  finish($sformatf(
         "four sources raised masked and unmasked, cleared and raised again on chain %0d", c));
endtask
