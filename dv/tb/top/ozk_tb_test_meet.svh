// last clock with o_irq high
longint unsigned irq_last_high;
initial irq_last_high = 0;
always @(posedge clk) if (irq === 1'b1) irq_last_high <= cycle;

// clocks from the completion of a JOB_CMD write to the first clock with o_irq high
task automatic irq_offset(input logic [31:0] command, output int offset);
  longint unsigned start;
  u_apb.write(REG_JOB_CMD, command);
  start = u_apb.last_done;
  while (irq !== 1'b1 && cycle < start + 20000) @(posedge clk);
  offset = int'(cycle - start);
  if (irq !== 1'b1) fail($sformatf("job 0x%08h raised no interrupt", command));
  u_apb.write(REG_IRQ_STATUS, 32'hF);
endtask

task automatic wait_idle();
  logic [31:0] status;
  do u_apb.read(REG_JOB_STATUS, status); while (status[0]);
endtask

// A write whose access completes at start + offset, give or take the setup
// clocks, so that a sweep of offsets passes over the event clock.
task automatic write_at(input longint unsigned start, input int offset, input logic [15:0] addr,
                        input logic [31:0] data, output int done);
  while (cycle + 2 < start + longint'(offset)) @(posedge clk);
  u_apb.write(addr, data);
  done = int'(u_apb.last_done - start);
endtask

task automatic read_at(input longint unsigned start, input int offset, input logic [15:0] addr,
                       output logic [31:0] data, output int done);
  while (cycle + 2 < start + longint'(offset)) @(posedge clk);
  u_apb.read(addr, data);
  done = int'(u_apb.last_done - start);
endtask

// Runs the queued transfers and fails unless every one completed without
// wait states in the clock right after the one before.
task automatic run_back_to_back(string name);
  int count;
  count = u_apb.queue.size();
  u_apb.run_queue();
  for (int n = 1; n < count; n++) begin
    if (u_apb.queue_done[n] != u_apb.queue_done[n-1] + 2) begin
      fail($sformatf("%s: transfer %0d completed %0d clocks after transfer %0d, expected 2", name,
                     n, u_apb.queue_done[n] - u_apb.queue_done[n-1], n - 1));
    end
  end
endtask

function automatic logic [1:0] shadow_state(logic [31:0] status);
  return status[14] ? status[7:6] : status[5:4];
endfunction

task automatic test_meet();
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] command;
  logic [31:0] clocks;
  bit steered;
  longint unsigned start;
  int event_offset;
  int done;
  int first_done;
  int last_done;
  int c;
  int trials;
  int entries;
  int kept;
  int done_offset;

  c = CHAINS - 1;
  foreach (driver[n]) begin
    driver[n].source = SOURCE_RANDOM;
    driver[n].amplitude = 8000;
  end
  u_apb.write(REG_ILC_CTRL, 32'h0000_A408);
  trials = 0;

  // W1C of JOB_DONE across the clock of a REF_CAPTURE's done event: the
  // event must never be lost
  u_apb.write(REG_IRQ_ENABLE, 32'h1);
  command = 32'(c) << 4 | 32'(JOB_REF_CAPTURE);
  irq_offset(command, event_offset);
  done_offset = event_offset;

  // JOB_CLOCKS holds the length of the last job, which ends just before the interrupt
  u_apb.read(REG_JOB_CLOCKS, clocks);
  repeat (100) @(posedge clk);
  expect_read("JOB_CLOCKS 100 clocks later", REG_JOB_CLOCKS, clocks);
  if (int'(clocks) > event_offset || int'(clocks) < event_offset - 3) begin
    fail($sformatf(
         "JOB_CLOCKS %0d with o_irq high %0d clocks after the command", clocks, event_offset));
  end
  first_done = 1 << 30;
  last_done  = 0;
  for (int offset = event_offset - 6; offset <= event_offset + 3; offset++) begin
    u_apb.write(REG_JOB_CMD, command);
    start = u_apb.last_done;
    write_at(start, offset, REG_IRQ_STATUS, 32'h1, done);
    wait_idle();
    u_apb.read(REG_IRQ_STATUS, status);
    if (irq_last_high < start && !status[0]) begin
      fail($sformatf(
           "JOB_DONE lost by a W1C write done %0d clocks after the command, irq at %0d",
           done,
           event_offset
           ));
    end
    if (done < first_done) first_done = done;
    if (done > last_done) last_done = done;
    u_apb.write(REG_IRQ_STATUS, 32'hF);
    trials++;
  end
  if (first_done > event_offset - 2 || last_done < event_offset + 1) begin
    fail($sformatf(
         "W1C sweep covered %0d to %0d clocks, irq at %0d", first_done, last_done, event_offset));
  end

  // a MONITOR steers the ORx to its chain and hands it back to ORX_SELECT
  monitor_alignment(c, 1'b1);
  u_apb.write(REG_JOB_CMD, 32'(c) << 4 | 32'(JOB_MONITOR));
  steered = 1'b0;
  do begin
    u_apb.read(REG_JOB_STATUS, status);
    if (orx_sel == 2'(c)) steered = 1'b1;
  end while (status[0]);
  repeat (16) @(posedge clk);
  if (!steered) fail($sformatf("o_orx_sel never showed chain %0d during its MONITOR", c));
  if (orx_sel !== 2'd0)
    fail($sformatf("o_orx_sel is %0d after the MONITOR, ORX_SELECT 0", orx_sel));
  expect_read("CAP_CTRL after the MONITOR", REG_CAP_CTRL, 32'h0);
  u_apb.write(REG_IRQ_STATUS, 32'hF);

  // A LOG_DATA read across the clock at which a refused MONITOR logs, with
  // three older entries: every entry must come out once, in order.
  u_apb.write(chain_reg(c, CH_ALIGN_DELAY), 32'h0);
  u_apb.write(REG_IRQ_ENABLE, 32'h2);
  command = 32'(c) << 4 | 32'(JOB_MONITOR);
  irq_offset(command, event_offset);
  u_apb.read(REG_LOG_DATA, data);
  for (int offset = event_offset - 8; offset <= event_offset + 2; offset++) begin
    for (int n = 0; n < 3; n++) u_apb.write(16'h0008, 32'(n), 4'hF, 1'b1);
    u_apb.write(REG_JOB_CMD, command);
    start = u_apb.last_done;
    read_at(start, offset, REG_LOG_DATA, data, done);
    entries = 0;
    kept = 0;
    if (data[31]) begin
      if (data[4:0] != ERR_REFUSED_WRITE) fail($sformatf("first entry read 0x%08h", data));
      entries++;
    end
    wait_idle();
    forever begin
      u_apb.read(REG_LOG_DATA, data);
      if (!data[31]) break;
      entries++;
      if (entries <= 3 && data[4:0] != ERR_REFUSED_WRITE) begin
        fail($sformatf(
             "read %0d clocks after the command: entry %0d reads 0x%08h", done, entries, data));
      end
      if (entries == 4) begin
        if (data[4:0] != ERR_NO_ALIGNMENT || data[9:8] != 2'(c)) begin
          fail($sformatf("read %0d clocks after the command: last entry reads 0x%08h", done, data));
        end
        kept++;
      end
    end
    if (entries != 4 || kept != 1) begin
      fail($sformatf(
           "read %0d clocks after the command: %0d entries came out, expected 4", done, entries));
    end
    u_apb.write(REG_IRQ_STATUS, 32'hF);
    trials++;
  end
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  expect_read("LOG_STATUS", REG_LOG_STATUS, 32'h0);

  // BUSY in the clock right behind the command, with no idle clock between
  // transfers. A refused code and an ABORT at idle start nothing.
  wait_idle();
  u_apb.write(REG_IRQ_STATUS, 32'hF);
  command = 32'(c) << 4 | 32'(JOB_REF_CAPTURE);
  u_apb.queue_write(REG_JOB_CMD, 32'(c) << 4 | 32'h6);
  u_apb.queue_read(REG_JOB_STATUS);
  u_apb.queue_write(REG_JOB_CMD, 32'(JOB_ABORT));
  u_apb.queue_read(REG_JOB_STATUS);
  u_apb.queue_write(REG_JOB_CMD, command);
  u_apb.queue_read(REG_JOB_STATUS);
  u_apb.queue_read(REG_JOB_STATUS);
  u_apb.queue_read(REG_JOB_STATUS);
  u_apb.queue_read(chain_reg(c, CH_STATUS));
  run_back_to_back("JOB_CMD then JOB_STATUS");
  if (!u_apb.queue_slverr[0]) fail("JOB_CMD with job code 6 answered without PSLVERR");
  if (u_apb.queue_slverr[2] || u_apb.queue_slverr[4]) fail("ABORT or REF_CAPTURE at idle answered PSLVERR");
  if (u_apb.queue_rdata[1][0]) fail("BUSY reads 1 right after a refused JOB_CMD");
  if (u_apb.queue_rdata[3][0]) fail("BUSY reads 1 right after an ABORT at idle");
  for (int n = 5; n <= 7; n++) begin
    if (!u_apb.queue_rdata[n][0]) begin
      fail($sformatf("JOB_STATUS read %0d clocks after the REF_CAPTURE write reads 0x%08h, BUSY clear",
                     u_apb.queue_done[n] - u_apb.queue_done[4], u_apb.queue_rdata[n]));
    end
  end
  if (!u_apb.queue_rdata[8][21]) fail($sformatf("CH_STATUS 0x%08h during the REF_CAPTURE, JOB clear",
                                                u_apb.queue_rdata[8]));
  expected_log.push_back('{code: ERR_REFUSED_WRITE, chain: 2'd0, phase: PHASE_IDLE});

  // PSTRB = 0 on the datapath configuration of a chain a job owns: refused
  u_apb.queue_read(REG_JOB_STATUS);
  u_apb.queue_write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_0102, 4'h0);
  u_apb.queue_write(chain_reg(c, CH_COEFF_MAP), 32'h0000_0090, 4'h0);
  u_apb.queue_read(REG_JOB_STATUS);
  run_back_to_back("PSTRB = 0 during a job");
  if (!u_apb.queue_slverr[1] || !u_apb.queue_slverr[2]) begin
    fail("a PSTRB = 0 write to the datapath configuration of the job's chain was accepted");
  end
  if (!u_apb.queue_rdata[0][0] || u_apb.queue_rdata[0][15:12] != u_apb.queue_rdata[3][15:12]) begin
    fail($sformatf("JOB_STATUS 0x%08h and 0x%08h around the refused writes", u_apb.queue_rdata[0],
                   u_apb.queue_rdata[3]));
  end
  repeat (2) begin
    expected_log.push_back('{code: ERR_REFUSED_WRITE, chain: 2'(c),
                             phase: phase_e'(u_apb.queue_rdata[0][15:12])});
  end
  wait_idle();
  check_log(1'b0);
  u_apb.write(REG_IRQ_STATUS, 32'hF);

  // PSTRB = 0 on an open chain: accepted, no byte written, the loaded bank kept
  u_apb.write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_0203);
  u_apb.write(chain_reg(c, CH_COEFF_MAP), 32'h0000_1090);
  u_apb.write(WIN_LUT_BASE + 16'(c * 'h1000), 32'h1000_0000);
  u_apb.read(chain_reg(c, CH_STATUS), status);
  if (shadow_state(status) != BANK_LOADED) begin
    fail($sformatf("CH_STATUS 0x%08h after a LUT write, shadow bank not loaded", status));
  end
  u_apb.queue_write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_0F0F, 4'h0);
  u_apb.queue_write(chain_reg(c, CH_COEFF_MAP), 32'hFFFF_FFFF, 4'h0);
  u_apb.queue_read(chain_reg(c, CH_BRANCH_CFG));
  u_apb.queue_read(chain_reg(c, CH_COEFF_MAP));
  u_apb.queue_read(chain_reg(c, CH_STATUS));
  run_back_to_back("PSTRB = 0 on an open chain");
  if (u_apb.queue_slverr[0] || u_apb.queue_slverr[1]) begin
    fail("a PSTRB = 0 write to the datapath configuration of an open chain answered PSLVERR");
  end
  if (u_apb.queue_rdata[2] != 32'h0000_0203 || u_apb.queue_rdata[3] != 32'h0000_1090) begin
    fail($sformatf("CH_BRANCH_CFG 0x%08h and CH_COEFF_MAP 0x%08h after PSTRB = 0 writes",
                   u_apb.queue_rdata[2], u_apb.queue_rdata[3]));
  end
  if (shadow_state(u_apb.queue_rdata[4]) != BANK_LOADED) begin
    fail($sformatf("CH_STATUS 0x%08h after PSTRB = 0 writes, the loaded bank was emptied",
                   u_apb.queue_rdata[4]));
  end

  // the same value with one byte strobed empties the banks
  u_apb.write(chain_reg(c, CH_BRANCH_CFG), 32'h0000_0203, 4'h1);
  u_apb.read(chain_reg(c, CH_STATUS), status);
  if (shadow_state(status) != BANK_EMPTY) begin
    fail($sformatf("CH_STATUS 0x%08h after a strobed CH_BRANCH_CFG write, bank not emptied", status));
  end
  u_apb.write(chain_reg(c, CH_BRANCH_CFG), 32'h0);
  u_apb.write(chain_reg(c, CH_COEFF_MAP), 32'h0);
  check_log(1'b0);

  finish($sformatf(
         "%0d trials, no interrupt or log entry lost, o_irq %0d clocks after REF_CAPTURE and %0d after a refused MONITOR, JOB_CLOCKS %0d, BUSY set right behind JOB_CMD, PSTRB = 0 writes refused on a job's chain and without effect on an open one",
         trials,
         done_offset,
         event_offset,
         clocks
         ));
endtask
