  // Small-cell slope table after IDENTIFY, and one TRACK with its own amplitude threshold

  localparam logic [15:0] SLOPE_TRACK_THRESHOLD = 16'h1400;
  localparam int SLOPE_MIN = 2048;
  localparam int SLOPE_MAX = 32767;

  // Waits for the job interrupt like wait_job, with one slope window read
  // between two status polls. A read must either return the table read
  // before the job or be refused while the bin fitter runs.
  task automatic wait_job_slope_reads(input longint unsigned limit, input int slopes[LUT_NODES],
                                      output err_e result, output int served, output int refused);
    longint unsigned deadline;
    logic [31:0] data;
    bit slverr;
    int phase_before;
    int node;
    deadline = cycle + limit;
    served = 0;
    refused = 0;
    node = 0;
    forever begin
      if (irq) break;
      if (cycle >= deadline) begin
        fail($sformatf("TRACK not finished within %0d clocks, phase %0d", limit, phase_now));
        result = ERR_NONE;
        return;
      end
      poll_status();
      phase_before = phase_now;
      u_apb.access(1'b0, slope_addr(chain, 0, node), 32'h0, 4'h0, data, slverr);
      poll_status();
      if (slverr) begin
        refused++;
        if (data != 0) fail($sformatf("refused slope read returns 0x%08h", data));
        if (phase_before != PHASE_FIT && phase_now != PHASE_FIT) begin
          fail($sformatf("slope read refused between phases %0d and %0d", phase_before, phase_now));
        end
      end else begin
        served++;
        if (int'(data) != slopes[node]) begin
          fail($sformatf("slope node %0d reads %0d during TRACK, %0d before", node, data,
                         slopes[node]));
        end
      end
      node = (node + 1) % LUT_NODES;
      run_hooks();
    end
    job_end_cycle = cycle;
    reg_read(REG_IRQ_STATUS, last_irq_status);
    reg_read(REG_JOB_STATUS, last_job_status);
    reg_read(REG_JOB_CLOCKS, last_job_clocks);
    reg_write(REG_IRQ_STATUS, 32'hF);
    result = err_e'(last_job_status[20:16]);
    if (last_job_status[0]) fail("JOB_STATUS.BUSY still set after the job interrupt");
  endtask

  task automatic test_small_slope();
    int slopes[LUT_NODES];
    int other[LUT_NODES];
    int after[LUT_NODES];
    logic [31:0] word;
    logic [31:0] status;
    err_e result;
    int served;
    int refused;
    int live_bank;

    small_identify_sequence();

    // table of the identified chain's live bank, and the empty tables
    expect_slope_valid(chain, 0, 1'b1, "after IDENTIFY");
    expect_slope_valid(chain, 1, 1'b0, "after IDENTIFY");
    expect_slope_valid(1 - chain, 0, 1'b0, "after IDENTIFY");
    expect_slope_valid(1 - chain, 1, 1'b0, "after IDENTIFY");
    read_slope_table(chain, 0, "slope_identify.txt", slopes);
    foreach (slopes[n]) begin
      if (slopes[n] < SLOPE_MIN || slopes[n] > SLOPE_MAX) begin
        fail($sformatf("slope node %0d reads %0d, outside %0d to %0d", n, slopes[n], SLOPE_MIN,
                       SLOPE_MAX));
      end
    end
    read_slope_table(1 - chain, 0, "", other);
    foreach (other[n]) begin
      if (other[n] != 0) begin
        fail($sformatf("invalid table of chain %0d reads %0d at node %0d", 1 - chain, other[n], n));
      end
    end

    // writes into the live bank and partial writes are refused
    u_apb.write(slope_addr(chain, 0, 5), 32'h0000_1234, 4'hF, 1'b1);
    u_apb.write(slope_addr(1 - chain, 0, 63), 32'h0000_1234, 4'h3, 1'b1);
    read_log();
    if (log_entries.size() != 2 || log_entries[0].code != ERR_REFUSED_WRITE ||
        log_entries[0].chain != chain || log_entries[0].phase != PHASE_IDLE ||
        log_entries[1].code != ERR_REFUSED_WRITE || log_entries[1].chain != 1 - chain ||
        log_entries[1].phase != PHASE_IDLE) begin
      fail($sformatf("%0d log entries after two slope window writes, expected two refusals",
                     log_entries.size()));
    end
    reg_read(slope_addr(chain, 0, 5), word);
    if (int'(word) != slopes[5]) fail("slope node 5 changed after a refused write");

    // tracking threshold apart from the ILC one
    reg_write(REG_TRACK_AMP_THRESHOLD, 32'(SLOPE_TRACK_THRESHOLD));
    reg_read(REG_TRACK_AMP_THRESHOLD, word);
    if (word != 32'(SLOPE_TRACK_THRESHOLD)) begin
      fail($sformatf("TRACK_AMP_THRESHOLD reads 0x%08h", word));
    end
    reg_read(REG_ILC_AMP_THRESHOLD, word);
    info("track_threshold", $sformatf("%0d", SLOPE_TRACK_THRESHOLD));
    info("ilc_threshold", $sformatf("%0d", word[15:0]));

    u_plant.pa[chain].drift(-0.8, 6.0, 2000.0);
    run_traffic(6 * samples, "settle");
    run_traffic(2 * samples, "drifted");

    clear_hooks();
    lut_pending = 1'b1;
    lut_path = "track1_lut.txt";
    start_job(JOB_TRACK, chain);
    wait_job_slope_reads(200000, slopes, result, served, refused);
    info("track1_result", $sformatf("%0d", result));
    info("slope_reads", $sformatf("%0d %0d", served, refused));
    if (result != ERR_NONE && result != ERR_NOT_BETTER) begin
      fail($sformatf("TRACK ended with code %0d", result));
    end
    if (lut_pending) fail("TRACK never showed PHASE_VERIFY, LUT not read");
    else if (!lut_read_in_verify) fail("TRACK LUT read back ended after PHASE_VERIFY");
    if (refused == 0) fail("no slope read was refused while the bin fitter ran");
    if (served == 0) fail("no slope read was served during TRACK");
    dump_capture(CAP_MEM_PLAY0, samples, "track1_play0.txt");

    // the live set keeps the table, and the candidate bank carries a copy
    expect_slope_valid(chain, 0, 1'b1, "after TRACK");
    expect_slope_valid(chain, 1, 1'b1, "after TRACK");
    chain_status(status);
    live_bank = status[1:0] == SEL_BANK1 ? 1 : 0;
    info("track_live_bank", $sformatf("%0d", live_bank));
    read_slope_table(chain, live_bank, "slope_track.txt", after);
    foreach (after[n]) begin
      if (after[n] != slopes[n]) begin
        fail($sformatf("slope node %0d reads %0d after TRACK, %0d before", n, after[n], slopes[n]));
      end
    end

    tracing = 1'b0;
    finish($sformatf("slope table read back, %0d reads served and %0d refused during TRACK", served,
                     refused), 1'b1);
  endtask
