// The plant is logged clock by clock while the block passes traffic in
// bypass, and the Python mirror replays the log and judges it.
task automatic test_plant();
  string path[2];
  string log_path;
  int clocks;

  if (!$value$plusargs("NR_A=%s", path[0])) $fatal(1, "+NR_A=file is required");
  if (!$value$plusargs("NR_B=%s", path[1])) $fatal(1, "+NR_B=file is required");
  if (!$value$plusargs("PLANT_LOG=%s", log_path)) $fatal(1, "+PLANT_LOG=file is required");

  // ORx with a fraction, a rotation, 30 dB SNR and a few peaks over range
  u_plant.orx.delay = 57;
  u_plant.orx.set_frac(0.3);
  u_plant.orx.gain = 1.8;
  u_plant.orx.phase_deg = 30.0;
  u_plant.orx.snr_db = 30.0;
  u_plant.orx.signal_rms = 0.47;
  u_plant.orx.seed = 64'd7;

  // the block output is all zero here, so empty plant memories are exact
  u_plant.restart();
  u_plant.open_log(log_path);

  foreach (driver[c]) begin
    if (c < 2) begin
      driver[c].load(path[c]);
      driver[c].source = SOURCE_FILE;
    end else begin
      driver[c].source = SOURCE_RANDOM;
      driver[c].amplitude = 8000;
      driver[c].valid_percent = 90;
    end
  end

  // thermal step and drift, steering, a slip, blanking and a valid gap
  repeat (1500) @(posedge clk);
  u_plant.step(0, 1.0, 5.0);
  repeat (1000) @(posedge clk);
  u_plant.drift(1 % CHAINS, -0.5, 3.0, 2000.0);
  u_apb.write(REG_CAP_CTRL, 32'(1 % CHAINS));
  repeat (1000) @(posedge clk);
  u_plant.slip(1);
  repeat (500) @(posedge clk);
  u_plant.blank(1'b1);
  repeat (200) @(posedge clk);
  u_plant.blank(1'b0);
  u_plant.gap(u_plant.period + 100, 50);
  u_apb.write(REG_CAP_CTRL, 32'(CHAINS - 1));
  repeat (1300) @(posedge clk);

  clocks = int'(u_plant.period);
  u_plant.close_log();
  if (total_errors() != 0) finish("plant run");
  $display("LOGGED top_plant: %0d clocks of plant log in %s", clocks, log_path);
  $finish;
endtask
