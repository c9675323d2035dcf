  task automatic test_small_swaps();
    small_identify_sequence();
    small_track_sequence(1);
    tracing = 1'b0;
    finish("identification and one TRACK job", 1'b1);
  endtask
