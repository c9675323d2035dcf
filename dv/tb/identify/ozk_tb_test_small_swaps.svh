  task automatic test_small_swaps();
    small_identify_sequence();
    small_track_sequence(2, 1'b1);
    tracing = 1'b0;
    finish("identification and two TRACK jobs, the last refused", 1'b1);
  endtask
