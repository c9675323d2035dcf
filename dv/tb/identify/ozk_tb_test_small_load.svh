  // A set loaded over APB with its slope table, committed by VERIFY and tracked

  localparam int LOAD_SLOPE_FIRST = 'h0C00;
  localparam int LOAD_SLOPE_STEP = 96;

  task automatic read_lut_file(input string path, output logic [31:0] words[LUT_NODES]);
    int fd;
    int branch;
    int node;
    int value_i;
    int value_q;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%d %d %d %d", branch, node, value_i, value_q) == 4) begin
      if (branch == 0) words[node] = {16'(value_i), 16'(value_q)};
    end
    $fclose(fd);
  endtask

  task automatic test_small_load();
    err_e result;
    logic [31:0] status;
    logic [31:0] margin;
    logic [31:0] lut[LUT_NODES];
    int loaded[LUT_NODES];
    int seen[LUT_NODES];
    int shadow;
    int fd;

    small_identify_sequence();
    chain_status(status);
    shadow = int'(status[14]);
    info("load_bank", $sformatf("%0d", shadow));

    // slopes of nodes 0 to 62, then the LUT, then the last slope
    fd = $fopen("slope_loaded.txt", "w");
    for (int node = 0; node < LUT_NODES; node++) begin
      loaded[node] = LOAD_SLOPE_FIRST + node * LOAD_SLOPE_STEP;
      $fwrite(fd, "%0d %0d\n", node, loaded[node]);
    end
    $fclose(fd);
    for (int node = 0; node < LUT_NODES - 1; node++) begin
      reg_write(slope_addr(chain, shadow, node), 32'hABCD_0000 | 32'(loaded[node]));
    end
    expect_slope_valid(chain, shadow, 1'b0, "63 of 64 slopes written");
    read_lut_file("lut_identify.txt", lut);
    fd = $fopen("lut_loaded.txt", "w");
    for (int node = 0; node < LUT_NODES; node++) begin
      reg_write(WIN_LUT_BASE + 16'(chain * 'h1000 + node * 4), lut[node]);
      $fwrite(fd, "0 %0d %0d %0d\n", node, $signed(lut[node][31:16]), $signed(lut[node][15:0]));
    end
    $fclose(fd);
    expect_slope_valid(chain, shadow, 1'b0, "LUT written, last slope missing");
    reg_write(slope_addr(chain, shadow, LUT_NODES - 1), 32'(loaded[LUT_NODES-1]));
    expect_slope_valid(chain, shadow, 1'b1, "complete load");
    expect_slope_valid(chain, 1 - shadow, 1'b1, "complete load");

    // the live bank refuses slope writes
    reg_write(slope_addr(chain, 1 - shadow, 0), 32'h0000_2000, 1'b1);
    read_log();
    if (log_entries.size() != 1 || log_entries[0].code != ERR_REFUSED_WRITE) begin
      fail("a slope write into the live bank was not refused with ERR_REFUSED_WRITE");
    end

    read_slope_table(chain, shadow, "", seen);
    foreach (seen[n]) begin
      if (seen[n] != loaded[n]) fail($sformatf("loaded slope node %0d reads %0d, wrote %0d", n, seen[n], loaded[n]));
    end
    chain_status(status);
    info("loaded_status", $sformatf("%h", status));
    if (bank_state_e'(status[4+2*shadow+:2]) != BANK_LOADED) fail("shadow bank not loaded after the APB load");
    if (owner_e'(status[8+2*shadow+:2]) != OWNER_APB) fail("shadow bank not owned by APB after the load");
    if (status[17+shadow]) fail("theta-valid flag of the APB load set");

    // A margin of 1/4096 commits the load, which holds the live LUT.
    reg_read(REG_MARGIN, margin);
    reg_write(REG_MARGIN, 32'h0001);
    clear_hooks();
    start_job(JOB_VERIFY, chain);
    wait_job(200000, 1'b1, result);
    info("verify_result", $sformatf("%0d", result));
    if (result != ERR_NONE) fail($sformatf("VERIFY of the APB load ended with code %0d", result));
    expect_idle_chain(sel_e'(shadow + 1), "verify");
    reg_write(REG_MARGIN, margin);
    read_log();
    expect_slope_valid(chain, shadow, 1'b1, "after VERIFY");
    read_slope_table(chain, shadow, "slope_verified.txt", seen);

    small_track_sequence(1, 1'b0);
    tracing = 1'b0;
    finish("APB load with its slope table committed by VERIFY, then TRACK", 1'b1);
  endtask
