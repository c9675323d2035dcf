`include "ozk_tb_review_tasks.svh"

  // A set identified with the traffic peak at 0.3 of full scale must not
  // replace one verified at full drive, and commits once PEAK_TOLERANCE is 0.
  localparam real SMALL_LOW_DRIVE_PEAK = 0.3;

  task automatic small_low_drive_identify(input string where, output err_e result);
    read_log();
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info({where, "_result"}, $sformatf("%0d %0d", result, last_job_clocks));
    if (!phase_seen[PHASE_VERIFY]) fail($sformatf("%s: the candidate was never verified", where));
  endtask

  task automatic test_small_low_drive();
    err_e result;
    logic [31:0] word;
    logic [31:0] tolerance;
    longint unsigned full_peak;
    longint unsigned low_peak;
    longint unsigned floor_peak;
    real scale;

    // REF holds one whole period of the traffic, so its peak is the file's
    small_commit_bank0(2, 1);
    traffic_original = driver[chain].samples;
    full_peak = traffic_peak_power();
    reg_read(chain_reg(chain, CH_PEAK_BANK0), word);
    info("full_peak", $sformatf("%0d %0d", full_peak, word));
    if (longint'(word) != full_peak) fail($sformatf("CH_PEAK_BANK0 reads %0d, REF peak %0d", word, full_peak));
    small_keep_live();

    // floor of the live bank against the peak at low drive
    reg_read(REG_PEAK_TOLERANCE, tolerance);
    scale = SMALL_LOW_DRIVE_PEAK * 32768.0 / traffic_peak();
    scale_traffic(scale);
    low_peak = traffic_peak_power();
    floor_peak = (full_peak * longint'(tolerance[15:0])) >> 16;
    info("low_peak", $sformatf("%0d %0d %h", low_peak, floor_peak, tolerance));
    if (low_peak >= floor_peak) fail($sformatf("low-drive peak %0d is not below the floor %0d", low_peak, floor_peak));
    repeat (1024) @(posedge clk);

    // MARGIN is 0, so the NMSE comparison passes and the peak decides
    small_low_drive_identify("low", result);
    expect_small_error(result, ERR_LOW_DRIVE, PHASE_DECIDE, "low drive");
    if (last_irq_status[IRQ_JOB_DONE]) fail("low drive: JOB_DONE raised as well");
    scale_traffic(1.0);
    small_expect_live_kept("low drive", 1'b1);

    // no floor
    reg_write(REG_PEAK_TOLERANCE, 32'h0);
    scale_traffic(scale);
    repeat (1024) @(posedge clk);
    small_low_drive_identify("no_floor", result);
    read_log();
    if (result != ERR_NONE) fail($sformatf("IDENTIFY at PEAK_TOLERANCE 0 ended with code %0d", result));
    if (log_has(ERR_LOW_DRIVE)) fail("IDENTIFY at PEAK_TOLERANCE 0 logged ERR_LOW_DRIVE");
    expect_idle_chain(SEL_BANK1, "no floor");
    reg_read(chain_reg(chain, CH_PEAK_BANK1), word);
    info("no_floor_peak", $sformatf("%0d", word));
    if (longint'(word) != low_peak) fail($sformatf("CH_PEAK_BANK1 reads %0d, REF peak %0d", word, low_peak));
    scale_traffic(1.0);
    finish($sformatf("peak %0d kept at full drive, IDENTIFY at %0d below the floor %0d: ERR_LOW_DRIVE, live set kept; at PEAK_TOLERANCE 0: code %0d, peak %0d kept",
                     full_peak, low_peak, floor_peak, result, word), 1'b0);
  endtask
