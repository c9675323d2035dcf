`include "ozk_tb_corner_tasks.svh"

  // An identification on one tone. Every basis column is then a multiple of
  // x, so the Gram matrix has rank one and only the loading keeps it regular.
  task automatic test_narrowband();
    string path;
    string name;
    string word;
    int fd;
    int flag;
    real gain_value;
    real low;
    real high;
    real estimate;
    real limit;
    string outcome;
    err_e result;
    bring_up(2048, 0, 2, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    commit_reference();

    // tone, its PA gains and the model's condition estimate
    path = {case_dir, "/corner_tone.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(fd, "%s %d %f %f %f", name, flag, gain_value, low, high) != 5) $fatal(1, "no gains in %s", path);
    if ($fscanf(fd, "%s %f %f %s", word, estimate, limit, outcome) != 4 || word != "condition") begin
      $fatal(1, "no condition line in %s", path);
    end
    $fclose(fd);
    info("tone", $sformatf("%s %.6e %.6e %s", name, estimate, limit, outcome));
    if (outcome != "fail") fail($sformatf("the model expects the tone to pass the solver, estimate %.3e", estimate));
    driver[chain].load({case_dir, "/", name, ".hex"});
    pa_small_gain = gain_value;
    j_min = low;
    j_max = high;
    set_ilc(2, 1'b0, 0, $clog2(samples), 0.75);
    write_step(chain, 1.0 / j_max);

    // solver limits at their reset values, against which the model decided
    reg_write(REG_SOLVER_LOADING, 32'h3586_37BD);
    reg_write(REG_SOLVER_COND_LIMIT, 32'h4A09_5440);

    // Lags 0 and 1 of a tone correlate equally, so the slip check could only
    // decide on noise. A coherence above 1.0 keeps it out of this test.
    reg_write(REG_CAP_SLIP_COHERENCE, 32'hFFFF);

    keep_chain();
    clear_hooks();
    start_job(JOB_IDENTIFY, chain);
    wait_job(300000, 1'b1, result);
    info("result", $sformatf("%0d", result));
    if (result == ERR_PIVOT) expect_job_error(result, ERR_PIVOT, PHASE_SOLVE, "tone");
    else expect_job_error(result, ERR_CONDITION, PHASE_SOLVE, "tone");
    expect_chain_kept("tone");
    finish($sformatf("tone: code %0d, model condition estimate %.3e against the limit %.1e", result,
                     estimate, limit), 1'b0);
  endtask
