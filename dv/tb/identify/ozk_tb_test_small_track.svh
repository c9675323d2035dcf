  task automatic test_small_track();
    small_identify_sequence();
    small_track_sequence(3, 1'b1);
    tracing = 1'b0;
    finish("identification and three TRACK jobs, the last refused", 1'b1);
  endtask
