`include "ozk_tb_review_tasks.svh"

  // Re-identification of a committed chain with L = 4. The baseline must
  // score the live set, so no repetition it captures may hold bypass output.
  // The job is aborted in PHASE_TRIAL to keep the baseline in OBS.
  task automatic test_reidentify_baseline();
    err_e result;
    logic [31:0] status;
    bring_up(2048, 2, 4, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    tracing = 1'b0;
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));

    // first set, its LUT read while it is the candidate
    clear_hooks();
    lut_pending = 1'b1;
    lut_path = "lut.txt";
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info("first_result", $sformatf("%0d", result));
    read_nmse("first_");
    if (result != ERR_NONE) fail($sformatf("first IDENTIFY ended with code %0d", result));
    if (lut_pending || !lut_read_in_verify) fail("the candidate LUT was not read inside PHASE_VERIFY");
    expect_idle_chain(SEL_BANK0, "first");
    read_log();

    tracing = 1'b1;
    info("second_first", $sformatf("%0d", cycle));
    clear_hooks();
    abort_phase = PHASE_TRIAL;
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info("second_last", $sformatf("%0d", cycle));
    tracing = 1'b0;
    info("second_result", $sformatf("%0d", result));
    read_log();
    if (abort_phase >= 0) fail("PHASE_TRIAL never seen, baseline capture not kept");
    read_nmse("second_");
    expect_idle_chain(SEL_BANK0, "second");
    dump_capture(CAP_MEM_REF, samples, "ref.txt");
    dump_capture(CAP_MEM_OBS0, samples, "obs0.txt");
    dump_capture(CAP_MEM_OBS1, samples, "obs1.txt");
    finish("re-identification baseline dumped", 1'b1);
  endtask
