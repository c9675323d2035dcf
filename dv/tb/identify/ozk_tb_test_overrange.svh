`include "ozk_tb_corner_tasks.svh"

  // overrange on one pair in the middle of one repetition and on the last
  // pair of the next, both in the baseline capture
  task automatic test_overrange();
    err_e result;
    bring_up(2048, 2, 1, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    plan_repetition = '{1, 2};
    plan_pair = '{samples / 4 + 3, samples / 2 - 1};
    plan_kind = '{EVENT_OVER_LANE0, EVENT_OVER_LANE1};
    run_baseline_capture(result);
    expect_idle_chain(SEL_BYPASS, "after");
    finish("baseline capture with overrange in two repetitions dumped", 1'b1);
  endtask
