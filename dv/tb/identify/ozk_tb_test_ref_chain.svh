  // REF captured on a chain other than the one captured before it

  localparam int REF_CHAIN_AMPLITUDE = 12000;
  localparam int REF_CHAIN_SLOT_PAIRS = 7;

  task automatic read_ref_pairs(input int count, output pair_t pairs[$]);
    logic [31:0] word[4];
    pairs.delete();
    reg_write(REG_CAP_WINDOW_PAGE, 32'(CAP_MEM_REF));
    for (int p = 0; p < count; p++) begin
      for (int k = 0; k < 4; k++) reg_read(WIN_CAP_BASE + 16'(p * 16 + k * 4), word[k]);
      pairs.push_back({word[2][15:0], word[3][15:0], word[0][15:0], word[1][15:0]});
    end
  endtask

  function automatic pair_t port_pair(record_t entry);
    return entry.valid ? entry.pair : '0;
  endfunction

  // The start is the log entry whose successors give REF pairs 1 to N/2 - 1,
  // which random or distinct traffic makes unique. Pair 0 is left to the
  // caller, so that a first pair from another chain can be named.
  task automatic locate_ref(input int c, output pair_t pairs[$], output int start, output int starts);
    int count;
    bit same;
    count = samples / 2;
    read_ref_pairs(count, pairs);
    start = -1;
    starts = 0;
    for (int s = 0; s + count <= driver[c].log.size(); s++) begin
      same = 1'b1;
      for (int k = 1; k < count && same; k++) same = pairs[k] == port_pair(driver[c].log[s+k]);
      if (same) begin
        if (start < 0) start = s;
        starts++;
      end
    end
  endtask

  task automatic check_ref_chain(input int c, input bit slot_start, input string where,
                                 output bit exact);
    pair_t pairs[$];
    int count;
    int start;
    int starts;
    int zeros;
    string other;
    count = samples / 2;
    exact = 1'b0;
    locate_ref(c, pairs, start, starts);
    if (start < 0) begin
      fail($sformatf("%s: REF pairs 1 to %0d are not consecutive pairs of chain %0d", where, count - 1, c));
      return;
    end
    if (starts > 1) fail($sformatf("%s: REF fits %0d places of chain %0d's input", where, starts, c));

    zeros = 0;
    for (int k = 0; k < count; k++) if (!driver[c].log[start+k].valid) zeros++;
    info({where, "_start"}, $sformatf("%0d %0d %0d", driver[c].log[start].cycle, job_start_cycle, zeros));
    if (driver[c].log[start].cycle <= job_start_cycle) begin
      fail($sformatf("%s: REF starts at the pair of cycle %0d, before the command at %0d", where,
                     driver[c].log[start].cycle, job_start_cycle));
    end
    if (!driver[c].log[start].valid) begin
      fail($sformatf("%s: REF starts at an invalid pair of chain %0d (cycle %0d)", where, c,
                     driver[c].log[start].cycle));
    end
    if (slot_start && !driver[c].log[start].slot) begin
      fail($sformatf("%s: REF starts at a pair of chain %0d without a slot strobe (cycle %0d)", where, c,
                     driver[c].log[start].cycle));
    end
    if (pairs[0] != driver[c].log[start].pair) begin
      other = "";
      foreach (driver[k]) begin
        if (k == c) continue;
        foreach (driver[k].log[n]) begin
          if (driver[k].log[n].cycle == driver[c].log[start].cycle && driver[k].log[n].pair == pairs[0]) begin
            other = $sformatf(", the pair of chain %0d in that cycle (valid %0d)", k, driver[k].log[n].valid);
          end
        end
      end
      fail($sformatf("%s: REF pair 0 is %h, chain %0d presented %h in cycle %0d%s", where, pairs[0], c,
                     driver[c].log[start].pair, driver[c].log[start].cycle, other));
      return;
    end
    exact = 1'b1;
  endtask

  task automatic ref_chain_step(input job_e job, input int c, input int valid_percent,
                                input bit slot_start, inout int exact_count);
    err_e result;
    bit exact;
    logic [31:0] word;
    string where;
    where = job == JOB_MONITOR ? "monitor" : "ref";
    where = $sformatf("%s_chain%0d_valid%0d", where, c, valid_percent);
    if (slot_start) where = {where, "_slot"};
    reg_read(REG_JOB_STATUS, word);
    info({where, "_previous"}, $sformatf("%0d", word[9:8]));
    foreach (driver[k]) begin
      driver[k].valid_percent = valid_percent;
      driver[k].log.delete();
      driver[k].logging = 1'b1;
    end
    repeat (64) @(posedge clk);

    clear_hooks();
    start_job(job, c, 1'b0, slot_start);
    wait_job(100000, 1'b1, result);
    foreach (driver[k]) driver[k].logging = 1'b0;
    info({where, "_result"}, $sformatf("%0d", result));
    if (result != ERR_NONE) begin
      fail($sformatf("%s: job ended with code %0d", where, result));
      return;
    end
    check_ref_chain(c, slot_start, where, exact);
    if (exact) exact_count++;
  endtask

  task automatic test_ref_chain();
    int exact_count;
    int steps;
    chain = 0;
    open_files();
    samples = 1024;
    configure_plant(1'b0, 40.0, 40, 0.3, 0.9, 30.0);
    foreach (driver[k]) begin
      driver[k].source = SOURCE_RANDOM;
      driver[k].amplitude = REF_CHAIN_AMPLITUDE;
      driver[k].slot_pairs = REF_CHAIN_SLOT_PAIRS;
    end
    repeat (200) @(posedge clk);
    reg_write(REG_IRQ_ENABLE, 32'h3);
    reg_write(REG_ILC_CTRL, 32'd1 | (32'($clog2(samples)) << 12));
    for (int c = 0; c < CHAINS; c++) write_alignment(c, 1.0);

    // no capture yet, so the previous chain is chain 0
    exact_count = 0;
    steps = 0;
`ifdef OZK_TB_SMALL
    ref_chain_step(JOB_REF_CAPTURE, 1, 100, 1'b0, exact_count);
    ref_chain_step(JOB_REF_CAPTURE, 0, 100, 1'b0, exact_count);
    ref_chain_step(JOB_REF_CAPTURE, 1, 60, 1'b0, exact_count);
    ref_chain_step(JOB_REF_CAPTURE, 0, 60, 1'b1, exact_count);
    ref_chain_step(JOB_REF_CAPTURE, 1, 60, 1'b1, exact_count);
    ref_chain_step(JOB_MONITOR, 0, 100, 1'b0, exact_count);
    ref_chain_step(JOB_MONITOR, 1, 100, 1'b0, exact_count);
    steps = 7;
`else
    ref_chain_step(JOB_REF_CAPTURE, 2, 100, 1'b0, exact_count);
    ref_chain_step(JOB_REF_CAPTURE, 3, 100, 1'b0, exact_count);
    ref_chain_step(JOB_REF_CAPTURE, 1, 60, 1'b0, exact_count);
    ref_chain_step(JOB_REF_CAPTURE, 0, 60, 1'b0, exact_count);
    ref_chain_step(JOB_REF_CAPTURE, 2, 60, 1'b1, exact_count);
    ref_chain_step(JOB_REF_CAPTURE, 0, 100, 1'b1, exact_count);
    ref_chain_step(JOB_MONITOR, 3, 100, 1'b0, exact_count);
    ref_chain_step(JOB_MONITOR, 1, 100, 1'b0, exact_count);
    steps = 8;
`endif
    finish($sformatf("%0d of %0d REF captures exact from the first pair of their own chain, %0d pairs each",
                     exact_count, steps, samples / 2));
  endtask
