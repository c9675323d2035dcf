  // Fraction sweep on a flat tone carrier over several ORx noise seeds, with a
  // compressing and then a linear memoryless PA. The estimates are judged by
  // score_align.py against the delay of the plant model.
  task automatic test_align_carrier(input string carrier, input int fractions, input int seeds);
    string path;
    string name;
    int fd;
    real rms;
    real spread;
    bit found;
    err_e result;
    int point;
    int loop_whole;
    real loop_frac;
    int bad;

    estimate_bring_up(2048, 0, 1, 1'b0, 40.0, 40, 0.0, 0.9, 30.0);

    // carrier and its RMS, which sets the ORx noise for 40 dB SNR
    path = {case_dir, "/align_tones.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    found = 1'b0;
    while ($fscanf(fd, "%s %f %f", name, rms, spread) == 3) begin
      if (name == carrier) begin
        found = 1'b1;
        break;
      end
    end
    $fclose(fd);
    if (!found) $fatal(1, "no carrier %s in %s", carrier, path);
    driver[chain].load({case_dir, "/", carrier, ".hex"});
    pa_small_gain = 1.0;
    reg_write(REG_ILC_INIT_GAIN, 32'(int'($floor(STEP_ONE / pa_small_gain + 0.5))));
    u_plant.orx.signal_rms = rms * u_plant.orx.gain;
    info("carrier", $sformatf("%s %.9f %.6f", carrier, rms, spread));
    info("points", $sformatf("%0d", 2 * fractions * seeds));
    info("loop_offset", $sformatf("%0d", 2 * (ACT_LATENCY - 1)));

    point = 0;
    bad = 0;
    for (int linear = 0; linear < 2; linear++) begin
      if (linear == 1) make_pa_linear();
      for (int f = 0; f < fractions; f++) begin
        for (int s = 0; s < seeds; s++) begin
          loop_frac = 0.0137 + 0.6180339887 * real'(f);
          loop_frac = loop_frac - $floor(loop_frac);
          loop_whole = 70 + (37 * (f * seeds + s) + 11 * linear) % 100;
          u_plant.orx.delay = loop_whole - 2 * (ACT_LATENCY - 1);
          u_plant.orx.set_frac(loop_frac);
          u_plant.orx.seed = 64'(77 + s);
          set_window(loop_whole - 31, 64);
          identify_to_update(60000, result);
          read_estimate($sformatf("point%0d_", point));
          info($sformatf("point%0d", point),
               $sformatf("%0d %0d %0d %.9f %0d %0d %0d %.9f", linear, s, u_plant.orx.delay,
                         loop_frac, result == ERR_ABORTED && abort_phase < 0, estimate_known,
                         estimate_delay, estimate_frac));
          if (result != ERR_ABORTED || abort_phase >= 0) begin
            fail($sformatf("loop delay %0d + %.4f: IDENTIFY ended with code %0d before its update pass",
                           loop_whole, loop_frac, result));
            bad++;
          end else if (!estimate_known) begin
            fail($sformatf("loop delay %0d + %.4f: KNOWN clear after the estimate", loop_whole,
                           loop_frac));
            bad++;
          end
          point++;
        end
      end
    end
    finish($sformatf("%0d estimates on %s, %0d without an estimate", point, carrier, bad), 1'b1);
  endtask
