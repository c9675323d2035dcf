  // MONITOR on several segments of steady traffic. The traffic after the
  // identification is the 8,192-sample carrier, so a 2,048-sample live
  // capture sees a different segment each time, not a rotation of one.
  localparam int SPREAD_VISITS = 8;

  task automatic test_monitor_spread();
    err_e result;
    logic [31:0] margin;
    logic [31:0] live_err;
    logic [31:0] live_ref;
    real value;
    real lowest;
    real highest;
    real loop_db;
    int lag;
    string history;

    bring_up(2048, 3, 6, 1'b0, 1'b1, 40.0, 40, 1.0);
    tracing = 1'b0;
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    if (result != ERR_NONE) fail($sformatf("IDENTIFY ended with code %0d", result));
    reg_read(REG_MARGIN, margin);

    driver[chain].load({case_dir, "/identify_nr_8192.hex"});
    repeat (256) @(posedge clk);
    measure_closed_loop(4096, loop_db, lag);

    lowest = 999.0;
    highest = -999.0;
    history = "";
    for (int visit = 0; visit < SPREAD_VISITS; visit++) begin
      repeat (500 + 733 * visit) @(posedge clk);
      clear_hooks();
      start_job(JOB_MONITOR, chain);
      wait_job(50000, 1'b1, result);
      if (result != ERR_NONE) fail($sformatf("MONITOR %0d ended with code %0d", visit, result));
      reg_read(chain_reg(chain, CH_NMSE_LIVE_ERR), live_err);
      reg_read(chain_reg(chain, CH_NMSE_LIVE_REF), live_ref);
      value = nmse_db(live_err, live_ref);
      info("monitor", $sformatf("%0d %0d %.3f", visit, result, value));
      history = {history, $sformatf(" %.2f", value)};
      if (value < lowest) lowest = value;
      if (value > highest) highest = value;
    end
    finish($sformatf({"spread %.2f dB over %0d MONITOR segments (%s dB) against MARGIN %.2f dB ",
                      "(0x%04h); closed loop %.1f dB at 40 dB ORx SNR"},
                     highest - lowest, SPREAD_VISITS, history.substr(1, history.len() - 1),
                     margin_register_db(margin), margin[15:0], loop_db), 1'b0);
  endtask
