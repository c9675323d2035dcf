  // JOB_STATUS phases while the bin fitter runs, in IDENTIFY and in TRACK

  task automatic test_small_phases();
    small_identify_sequence();
    small_track_sequence(1, 1'b0);
    tracing = 1'b0;
    finish("phases read while the bin fitter ran", 1'b1);
  endtask
