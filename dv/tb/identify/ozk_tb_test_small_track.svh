  task automatic test_small_track();
    small_identify_sequence();
    small_track_sequence(2);
    tracing = 1'b0;
    finish("identification and two TRACK jobs", 1'b1);
  endtask
