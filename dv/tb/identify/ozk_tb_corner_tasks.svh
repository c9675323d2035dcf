`ifndef OZK_TB_CORNER_TASKS_SVH
`define OZK_TB_CORNER_TASKS_SVH

  // corner-case tests

  localparam int REPETITION_GAP = 16;

  // chain state before a job that must leave it alone
  logic [31:0] kept_status;
  logic [31:0] kept_theta[64];
  int kept_bank;

  task automatic keep_chain();
    chain_status(kept_status);
    info("kept_status", $sformatf("%h", kept_status));
    kept_bank = int'(kept_status[1:0]) - 1;
    if (kept_bank >= 0) read_theta(chain, kept_bank, kept_theta);
    repeat (64) @(posedge clk);
    record_period(samples / 2);
  endtask

  // With shadow_built set the failed job got as far as building the shadow
  // bank, which then stays loaded and is only checked not to be committed.
  // Without compare_traffic the caller scores the traffic against the model.
  task automatic expect_chain_kept(input string where, input bit shadow_built = 1'b0,
                                   input bit compare_traffic = 1'b1);
    logic [31:0] status;
    int live_bank;
    int mismatches;
    chain_status(status);
    info({where, "_status"}, $sformatf("%h", status));
    live_bank = int'(kept_status[1:0]) - 1;
    if (status[1:0] != kept_status[1:0]) begin
      fail($sformatf("%s: live selection %0d, was %0d", where, status[1:0], kept_status[1:0]));
    end
    if (status[3:2] != kept_status[3:2]) begin
      fail($sformatf("%s: actuator selection %0d, was %0d", where, status[3:2], kept_status[3:2]));
    end
    for (int bank = 0; bank < 2; bank++) begin
      if (bank == live_bank || !shadow_built) begin
        if (status[4+2*bank+:2] != kept_status[4+2*bank+:2]) begin
          fail($sformatf("%s: bank %0d state %0d, was %0d", where, bank, status[4+2*bank+:2],
                         kept_status[4+2*bank+:2]));
        end
      end else if (bank_state_e'(status[4+2*bank+:2]) == BANK_COMMITTED) begin
        fail($sformatf("%s: shadow bank %0d is committed", where, bank));
      end
      if (status[8+2*bank+:2] != kept_status[8+2*bank+:2]) begin
        fail($sformatf("%s: bank %0d owner %0d, was %0d", where, bank, status[8+2*bank+:2],
                       kept_status[8+2*bank+:2]));
      end
    end
    if (status[13:12] != TRIAL_IDLE) fail($sformatf("%s: trial state %0d", where, status[13:12]));
    if (status[15]) fail($sformatf("%s: a change is still armed", where));
    if (status[21]) fail($sformatf("%s: a job still owns the chain", where));
    if (kept_bank >= 0) expect_theta(kept_theta, kept_bank, where);
    if (compare_traffic) begin
      repeat (64) @(posedge clk);
      compare_period(where, mismatches);
    end
  endtask

  // an identification that commits bank 0, the live set the corner cases must keep
  task automatic commit_reference();
    err_e result;
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info("reference_result", $sformatf("%0d", result));
    if (result != ERR_NONE) fail($sformatf("reference IDENTIFY ended with code %0d", result));
    chain_status(kept_status);
    if (bank_state_e'(kept_status[5:4]) != BANK_COMMITTED) fail("reference IDENTIFY left bank 0 uncommitted");
    expect_idle_chain(SEL_BANK0, "reference");
    read_log();
  endtask

  // Events on the repetitions of the baseline capture. The baseline plays yd
  // through bypass, so the playback index is read off the DAC output.
  int plan_repetition[$];
  int plan_pair[$];
  int plan_kind[$];
  localparam int EVENT_OVER_LANE0 = 0;
  localparam int EVENT_OVER_LANE1 = 1;
  localparam int EVENT_SLIP = 2;

  task automatic find_baseline_start(output longint unsigned start);
    int position[pair_t];
    int index;
    int ref_position;
    int last_index;
    start = 0;
    foreach (driver[chain].samples[p]) position[driver[chain].samples[p]] = p;
    wait (ref0_valid);
    ref_position = position.exists(ref0_pair) ? position[ref0_pair] : -1;
    if (ref_position < 0) begin
      fail("REF sample 0 is not in the traffic file");
      return;
    end
    wait (phase_now >= PHASE_FIT);
    last_index = -1;
    forever begin
      @(negedge clk);
      index = -1;
      if (dac_valid[chain] && position.exists(dac_pair[chain])) begin
        index = 2 * ((position[dac_pair[chain]] - ref_position + samples / 2) % (samples / 2));
      end
      if (index == 0 && last_index != samples - 2) begin
        start = cycle - (ACT_LATENCY - 1);
        break;
      end
      last_index = index;
    end
    info("baseline_start", $sformatf("%0d", start));
  endtask

  // A slip event moves the ORx one sample late in the gap before its
  // repetition and back in the gap after it.
  task automatic run_baseline_plan();
    longint unsigned start;
    longint unsigned at[$];
    int kind[$];
    int stride;
    longint unsigned swap_at;
    int swap_kind;
    stride = samples / 2 + REPETITION_GAP;
    find_baseline_start(start);
    if (start == 0) return;
    foreach (plan_repetition[n]) begin
      if (plan_kind[n] == EVENT_SLIP) begin
        at.push_back(start + 256 + plan_repetition[n] * stride - REPETITION_GAP / 2);
        kind.push_back(EVENT_SLIP);
        at.push_back(start + 256 + (plan_repetition[n] + 1) * stride - REPETITION_GAP / 2);
        kind.push_back(-EVENT_SLIP);
      end else begin
        at.push_back(start + 256 + plan_repetition[n] * stride + plan_pair[n]);
        kind.push_back(plan_kind[n]);
      end
    end

    // time order
    for (int n = 1; n < at.size(); n++) begin
      for (int m = n; m > 0 && at[m] < at[m-1]; m--) begin
        swap_at = at[m];
        at[m] = at[m-1];
        at[m-1] = swap_at;
        swap_kind = kind[m];
        kind[m] = kind[m-1];
        kind[m-1] = swap_kind;
      end
    end

    foreach (at[n]) begin
      while (cycle + 1 < at[n]) @(posedge clk);
      info("event", $sformatf("%0d %0d", at[n], kind[n]));
      case (kind[n])
        EVENT_OVER_LANE0: inject_over <= 2'b01;
        EVENT_OVER_LANE1: inject_over <= 2'b10;
        EVENT_SLIP: u_plant.slip(1);
        default: u_plant.slip(-1);
      endcase
      @(posedge clk);
      inject_over <= 2'b00;
    end
  endtask

  // baseline capture with the planned events, kept in OBS by an ABORT at the trial
  task automatic run_baseline_capture(output err_e result);
    int orx_delay;
    int over_count;
    int slip_count;
    orx_delay = u_plant.orx.delay;
    foreach (plan_repetition[n]) begin
      info("plan", $sformatf("%0d %0d %0d", plan_repetition[n], plan_pair[n], plan_kind[n]));
    end
    clear_hooks();
    ref0_pending = 1;
    abort_phase = PHASE_TRIAL;
    tracing = 1'b1;
    info("first", $sformatf("%0d", cycle));
    fork
      run_baseline_plan();
    join_none
    start_job(JOB_IDENTIFY, chain);
    wait_job(200000, 1'b1, result);
    disable fork;
    inject_over <= 2'b00;
    u_plant.orx.delay = orx_delay;
    info("result", $sformatf("%0d", result));
    info("last", $sformatf("%0d", cycle));
    read_log();
    if (abort_phase >= 0) fail("PHASE_TRIAL never seen, the baseline capture did not complete");
    if (result != ERR_ABORTED) fail($sformatf("baseline run ended with code %0d, expected the ABORT", result));
    if (log_has(ERR_CAP_REJECTS) || log_has(ERR_CAP_WATCHDOG)) fail("a capture failed in the baseline run");
    over_count = 0;
    slip_count = 0;
    foreach (plan_kind[n]) begin
      if (plan_kind[n] == EVENT_SLIP) slip_count++;
      else if (n == 0 || plan_repetition[n] != plan_repetition[n-1]) over_count++;
    end
    expect_rejects(over_count, 0, 0, slip_count, "baseline");
    read_nmse("");
    tracing = 1'b0;
    dump_capture(CAP_MEM_REF, samples, "ref.txt");
    dump_capture(CAP_MEM_OBS0, samples, "obs0.txt");
    dump_capture(CAP_MEM_OBS1, samples, "obs1.txt");
  endtask

  // waits for a phase (and iteration) during the job and then calls the action
  task automatic at_phase(input int phase, input int iteration, output longint unsigned seen);
    while (!(phase_now == phase && (iteration < 0 || iteration_now == iteration))) @(posedge clk);
    seen = cycle;
  endtask

`endif
