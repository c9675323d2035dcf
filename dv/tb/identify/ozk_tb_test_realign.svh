`include "ozk_tb_align_tasks.svh"

  // Identification of a chain whose delay has already been searched. The
  // first capture of every IDENTIFY is checked against its own sum, so no
  // capture may reject a repetition of a plant without a slip.

  localparam int REALIGN_ORX_DELAY = 26;
  localparam int REALIGN_FIRST_LAG = 60;
  localparam int REALIGN_LAGS = 64;

  task automatic realign_identify(input string where, inout int passed);
    err_e result;
    real expected;
    real error;
    int errors_before;
    int phase;
    errors_before = errors;
    clear_hooks();
    rejects_watch = 1'b1;
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    read_log();
    read_estimate({where, "_"});
    expected = loop_delay(0.0);
    error = delay_error(expected);
    phase = -1;
    foreach (log_entries[n]) if (log_entries[n].code == result) phase = log_entries[n].phase;
    info(where, $sformatf("%0d %0d %h %.6f %.6f", result, phase, rejects_seen, expected, error));
    if (result != ERR_NONE && result != ERR_NOT_BETTER) begin
      fail($sformatf("%s: IDENTIFY ended with code %0d logged in phase %0d, CAP_REJECTS 0x%08h", where,
                     result, phase, rejects_seen));
    end else if (rejects_seen != '0) begin
      fail($sformatf("%s: captures rejected overrange %0d, gap %0d, blanking %0d, slip %0d", where,
                     rejects_seen[7:0], rejects_seen[15:8], rejects_seen[23:16], rejects_seen[31:24]));
    end
    if (!estimate_known) fail($sformatf("%s: CH_ALIGN_DELAY.KNOWN clear after the job", where));
    else if ((error < 0.0 ? -error : error) > FRAC_LIMIT) begin
      fail($sformatf("%s: estimate %0d + %.5f, plant %.5f, error %.5f samples", where, estimate_delay,
                     estimate_frac, expected, error));
    end
    if (errors == errors_before) passed++;
  endtask

  task automatic test_realign();
    real fractions[4];
    int passed;
    chain = 0;
    open_files();
    configure_plant(1'b0, 60.0, REALIGN_ORX_DELAY, 0.5, 0.9, 30.0);
    make_pa_linear();
    load_signal(1024, 1'b0);
    tracing = 1'b0;
    repeat (200) @(posedge clk);
    reg_write(REG_IRQ_ENABLE, 32'h3);
`ifndef OZK_TB_SMALL
    write_datapath(chain);
    reg_write(REG_SOLVER_LOADING, SOLVER_LOADING);
    relax_norm_limit();
`endif
    set_estimate(1, 3, $clog2(samples), 1'b0);
    write_step(chain, 1.0 / j_max);
    set_window(REALIGN_FIRST_LAG, REALIGN_LAGS);
    reg_write(REG_CAP_SETTLE, 32'd256);

    fractions = '{0.5, 0.3, 0.7, 0.9};
    passed = 0;
    foreach (fractions[n]) begin
      u_plant.orx.set_frac(fractions[n]);
      repeat (64) @(posedge clk);
      realign_identify($sformatf("frac%0d_first", n), passed);
      realign_identify($sformatf("frac%0d_again", n), passed);
    end
    finish($sformatf("%0d of 8 IDENTIFY jobs at loop delay %0d + 0.5, 0.3, 0.7, 0.9 ended without a rejection and within %.3f samples",
                     passed, 2 * (ACT_LATENCY - 1) + REALIGN_ORX_DELAY, FRAC_LIMIT));
  endtask
