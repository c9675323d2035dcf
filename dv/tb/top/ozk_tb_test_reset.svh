// outputs after a reset released in cycle first: no valid pair before the
// first input pair has crossed, then every pair exact
function automatic void check_after_reset(int chain, longint unsigned first, output int compared);
  record_t in_record;
  record_t out_record;
  int mismatches;
  compared   = 0;
  mismatches = 0;
  foreach (sink[chain].log[n]) begin
    out_record = sink[chain].log[n];
    if (out_record.cycle < first) continue;
    if (out_record.cycle < first + ACT_LATENCY) begin
      if (out_record.valid) begin
        mismatches++;
        fail($sformatf(
             "chain %0d cycle %0d: o_dac_valid high %0d clocks after reset",
             chain,
             out_record.cycle,
             out_record.cycle - first
             ));
      end
      continue;
    end
    if (!input_at(chain, out_record.cycle - ACT_LATENCY, in_record)) continue;
    if (out_record.valid != in_record.valid
          || out_record.pair != (in_record.valid ? in_record.pair : pair_t'(0))) begin
      mismatches++;
      if (mismatches <= 5) begin
        fail($sformatf(
             "chain %0d cycle %0d after reset: out %0d %h, expected %0d %h",
             chain,
             out_record.cycle,
             out_record.valid,
             out_record.pair,
             in_record.valid,
             in_record.pair
             ));
      end
    end
    if (in_record.valid) compared++;
  end
endfunction

// one reset in mid-traffic with a write held on the bus, then a read and a
// CFR pair in the first cycle out of reset
task automatic reset_in_traffic(input int clocks, input bit first_is_write, output int compared,
                                output int checked);
  int ready_clocks;
  longint unsigned released;
  logic [31:0] data;
  int count;

  compared = 0;
  foreach (driver[c]) begin
    write_limit_plain(c, 32'h1000 + 32'(c));
    driver[c].source = SOURCE_RANDOM;
    driver[c].valid_percent = 100;
  end
  repeat (200) @(posedge clk);

  // the limit returns to 0x7FFF, so the traffic stays below it
  foreach (driver[c]) driver[c].amplitude = 23000;

  // reset with a write stuck on the bus, traffic running throughout
  start_logs();
  fork
    reset_dut(clocks);
    u_apb.hold_write(chain_reg(0, CH_PEAK_LIMIT), 32'h0000_0777, clocks - 1, ready_clocks);
  join
  released = cycle + 1;
  if (ready_clocks != 0) fail($sformatf("PREADY high in %0d clocks of reset", ready_clocks));

  if (first_is_write) begin
    u_apb.write(chain_reg(1 % CHAINS, CH_PEAK_LIMIT), 32'h0000_7FFE);
    if (u_apb.last_done != released + 2) begin
      fail($sformatf(
           "first write done in cycle %0d, reset released in %0d", u_apb.last_done, released));
    end
    expect_read("PEAK_LIMIT", chain_reg(1 % CHAINS, CH_PEAK_LIMIT), 32'h0000_7FFE);
    u_apb.write(chain_reg(1 % CHAINS, CH_PEAK_LIMIT), 32'h0000_7FFF);
  end else begin
    u_apb.read(REG_ID, data);
    if (data != ID_VALUE) fail($sformatf("ID reads 0x%08h in the first access after reset", data));
    if (u_apb.last_done != released + 2) begin
      fail($sformatf(
           "first read done in cycle %0d, reset released in %0d", u_apb.last_done, released));
    end
  end

  check_reset_values(checked);
  repeat (2 * ACT_LATENCY_LIMIT) @(posedge clk);
  stop_logs();
  foreach (driver[c]) begin
    check_after_reset(c, released, count);
    compared += count;
    if (count < 100) fail($sformatf("chain %0d: only %0d pairs after reset", c, count));
  end
  foreach (driver[c]) driver[c].amplitude = 32767;
endtask

task automatic write_limit_plain(int chain, logic [31:0] value);
  u_apb.write(chain_reg(chain, CH_PEAK_LIMIT), value);
endtask

task automatic test_reset();
  int count;
  int compared;
  int checked;
  int total_checked;
  logic [31:0] data;
  build_register_table();
  compared = 0;
  total_checked = 0;

  // first access out of a short power-on reset, then idle
  if (power_reset_short) begin
    u_apb.read(REG_ID, data);
    if (data != ID_VALUE) fail($sformatf("ID reads 0x%08h out of the power-on reset", data));
    if (u_apb.last_done != power_released + 2) begin
      fail($sformatf(
           "first read done in cycle %0d, power-on reset of %0d clocks released in %0d",
           u_apb.last_done,
           power_reset_clocks,
           power_released
           ));
    end
  end
  repeat (2000) @(posedge clk);

  // dirty the registers first, so that the reset values mean something
  u_apb.write(REG_ILC_STEP, 32'h0000_1111);
  u_apb.write(REG_STROBE_TIMEOUT, 32'h0000_0040);
  u_apb.write(REG_CAP_CTRL, 32'(CHAINS - 1));
  u_apb.write(REG_IRQ_ENABLE, 32'hF);
  foreach (driver[c]) u_apb.write(chain_reg(c, CH_ALIGN_DELAY), 32'h8000_0123);

  reset_in_traffic(12, 1'b0, count, checked);
  compared += count;
  total_checked += checked;
  if (orx_sel !== 2'd0) fail($sformatf("o_orx_sel is %0d after reset", orx_sel));

  u_apb.write(REG_ILC_STEP, 32'h0000_2222);
  reset_in_traffic(1, 1'b1, count, checked);
  compared += count;
  total_checked += checked;

  finish($sformatf(
         "power-on reset of %0d clock(s), 2 resets in traffic, %0d register reads at reset values, %0d pairs exact after reset, first access in the first cycle out of reset, reset cycles with o_dac_valid or PREADY high: %0d in the first cycle, %0d later",
         power_reset_clocks,
         total_checked,
         compared,
         reset_first_cycle_errors,
         reset_errors
         ));
endtask
