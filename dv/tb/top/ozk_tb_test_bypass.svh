task automatic test_bypass();
  string path[2];
  int latency[CHAINS];
  int compared[CHAINS];
  int total;
  string figures;

  if (!$value$plusargs("NR_A=%s", path[0])) $fatal(1, "+NR_A=file is required");
  if (!$value$plusargs("NR_B=%s", path[1])) $fatal(1, "+NR_B=file is required");

  // limit out of reach
  foreach (driver[c]) u_apb.write(chain_reg(c, CH_PEAK_LIMIT), 32'h0000_FFFF);

  // NR on even chains, full-scale random on odd ones, gaps on the upper half
  foreach (driver[c]) begin
    if (c % 2 == 0) begin
      driver[c].load(path[(c/2)%2]);
      driver[c].source = SOURCE_FILE;
    end else begin
      driver[c].source = SOURCE_RANDOM;
      driver[c].amplitude = 32767;
    end
    driver[c].valid_percent = c >= 2 ? 80 : 100;
    driver[c].slot_pairs = 320;
  end

  repeat (4) @(posedge clk);
  start_logs();
  repeat (6000) @(posedge clk);
  foreach (driver[c]) driver[c].source = SOURCE_IDLE;
  repeat (2 * ACT_LATENCY_LIMIT) @(posedge clk);
  stop_logs();

  total = 0;
  foreach (driver[c]) begin
    latency[c] = find_latency(c, 2 * ACT_LATENCY_LIMIT);
    if (latency[c] < 0) begin
      fail($sformatf("chain %0d: output never equals the input at any latency", c));
      void'(check_passthrough(c, ACT_LATENCY));
      compared[c] = 0;
      continue;
    end
    compared[c] = check_passthrough(c, latency[c]);
    total += compared[c];
    if (latency[c] != ACT_LATENCY) begin
      fail($sformatf("chain %0d: latency %0d clocks, specified %0d", c, latency[c], ACT_LATENCY));
    end
    if (latency[c] != latency[0]) begin
      fail($sformatf("chain %0d: latency %0d differs from chain 0 (%0d)", c, latency[c], latency[0]
           ));
    end
    if (compared[c] < 3000) fail($sformatf("chain %0d: only %0d valid pairs", c, compared[c]));
  end

  figures = "latency";
  foreach (latency[c]) figures = {figures, $sformatf(" %0d", latency[c])};
  figures = {
    figures,
    $sformatf(" clocks (limit %0d), %0d valid pairs equal to the input", ACT_LATENCY_LIMIT, total)
  };
  finish(figures);
endtask
