module ozk_tb_plant
  import ozk_pkg::*;
  import ozk_plant_pkg::*;
#(
    parameter int CHAINS = 4,
    parameter int ORX_WIDTH = 14
) (
    input logic i_clk,
    input pair_t [CHAINS-1:0] i_dac_pair,
    input logic [1:0] i_orx_sel,
    output logic o_orx_valid,
    output logic [4*ORX_WIDTH-1:0] o_orx_pair,
    output logic [1:0] o_orx_over
);

  localparam real DAC_SCALE = 32768.0;

  ozk_pa pa[CHAINS];
  ozk_orx orx;
  ozk_random junk;

  longint unsigned period;
  longint unsigned gap_first;
  longint unsigned gap_last;
  int gap_percent;
  int log_fd;

  real pa_re[CHAINS][2];
  real pa_im[CHAINS][2];
  int dac_i[CHAINS][2];
  int dac_q[CHAINS][2];

  initial begin
    foreach (pa[c]) pa[c] = new();
    orx = new(CHAINS, ORX_WIDTH);
    junk = new(64'hDAC0_0000);
    period = 0;
    gap_first = 1;
    gap_last = 0;
    gap_percent = 0;
    log_fd = 0;
    o_orx_valid = 1'b0;
    o_orx_pair = '0;
    o_orx_over = '0;
  end

  // start from empty memories, sample index zero on the next clock
  function automatic void restart();
    foreach (pa[c]) pa[c].clear();
    foreach (orx.hist_re[n]) begin
      orx.hist_re[n] = 0.0;
      orx.hist_im[n] = 0.0;
    end
    period = 0;
  endfunction

  function automatic void open_log(string path);
    log_fd = $fopen(path, "w");
    if (log_fd == 0) $fatal(1, "cannot open plant log %s", path);
    $fwrite(log_fd, "param chains %0d\nparam orx_width %0d\n", CHAINS, ORX_WIDTH);
    $fwrite(log_fd, "param pa_gain %.17g\nparam pa_saturation %.17g\nparam pa_smoothness %.17g\n",
            pa[0].gain, pa[0].saturation, pa[0].smoothness);
    $fwrite(log_fd, "param pa_pm_alpha %.17g\nparam pa_pm_beta %.17g\n", pa[0].pm_alpha,
            pa[0].pm_beta);
    for (int k = 0; k < PA_TAPS; k++) begin
      $fwrite(log_fd, "param pa_in_%0d %.17g %.17g\nparam pa_out_%0d %.17g %.17g\n", k,
              pa[0].in_re[k], pa[0].in_im[k], k, pa[0].out_re[k], pa[0].out_im[k]);
    end
    $fwrite(log_fd, "param pa_polynomial %0d", pa[0].polynomial);
    for (int k = 0; k < 4; k++) $fwrite(log_fd, " %.17g %.17g", pa[0].poly_re[k], pa[0].poly_im[k]);
    $fwrite(log_fd, "\n");
    $fwrite(log_fd, "param orx_delay %0d\nparam orx_frac %.17g\nparam orx_gain %.17g\n", orx.delay,
            orx.frac, orx.gain);
    $fwrite(log_fd, "param orx_phase_deg %.17g\nparam orx_snr_db %.17g\n", orx.phase_deg,
            orx.snr_db);
    $fwrite(log_fd, "param orx_signal_rms %.17g\nparam orx_seed %0d\n", orx.signal_rms, orx.seed);
  endfunction

  // the end line tells a complete log from one cut short by a crash
  function automatic void close_log();
    if (log_fd != 0) begin
      $fwrite(log_fd, "end %0d\n", period);
      $fclose(log_fd);
    end
    log_fd = 0;
  endfunction

  // thermal commands, slip, blanking and ORx valid gaps
  function automatic void drift(int chain, real gain_db, real phase_deg, real tau_samples);
    pa[chain].drift(gain_db, phase_deg, tau_samples);
    if (log_fd != 0) begin
      $fwrite(log_fd, "drift %0d %0d %.17g %.17g %.17g\n", period, chain, gain_db, phase_deg,
              tau_samples);
    end
  endfunction

  function automatic void step(int chain, real gain_db, real phase_deg);
    pa[chain].step(gain_db, phase_deg);
    if (log_fd != 0) begin
      $fwrite(log_fd, "step %0d %0d %.17g %.17g\n", period, chain, gain_db, phase_deg);
    end
  endfunction

  function automatic void slip(int samples);
    orx.delay += samples;
    if (log_fd != 0) $fwrite(log_fd, "slip %0d %0d\n", period, orx.delay);
  endfunction

  function automatic void blank(bit enable);
    orx.blanked = enable;
    if (log_fd != 0) $fwrite(log_fd, "blank %0d %0d\n", period, enable);
  endfunction

  function automatic void gap(longint unsigned first, longint unsigned length);
    gap_first = first;
    gap_last  = first + length - 1;
  endfunction

  function automatic real true_delay();
    return real'(orx.delay) + orx.frac;
  endfunction

  // one clock of the plant: PA per chain on the DAC pair just sampled, then
  // the ORx pair for the clock that starts now
  always @(posedge i_clk) begin
    int code_i[2];
    int code_q[2];
    bit over[2];
    bit valid;
    longint unsigned sample;

    foreach (pa[c]) begin
      for (int lane = 0; lane < 2; lane++) begin
        dac_i[c][lane] = int'(i_dac_pair[c][lane].i);
        dac_q[c][lane] = int'(i_dac_pair[c][lane].q);
        pa[c].process(real'(dac_i[c][lane]) / DAC_SCALE, real'(dac_q[c][lane]) / DAC_SCALE,
                      pa_re[c][lane], pa_im[c][lane]);
        orx.push(c, 2 * period + longint'(lane), pa_re[c][lane], pa_im[c][lane]);
      end
    end
    period++;

    // the interpolator reaches FRAC_HALF - 1 samples ahead of its centre
    if (orx.delay < ozk_plant_pkg::FRAC_HALF + 1)
      $fatal(1, "ORx delay %0d is too short", orx.delay);
    for (int lane = 0; lane < 2; lane++) begin
      sample = 2 * period + longint'(lane);
      orx.sample(int'(i_orx_sel), sample, code_i[lane], code_q[lane], over[lane]);
    end
    valid = !(period >= gap_first && period <= gap_last) && !junk.chance(gap_percent);

    if (valid) begin
      o_orx_pair <= {
        code_i[1][ORX_WIDTH-1:0],
        code_q[1][ORX_WIDTH-1:0],
        code_i[0][ORX_WIDTH-1:0],
        code_q[0][ORX_WIDTH-1:0]
      };
      o_orx_over <= {over[1], over[0]};
    end else begin
      o_orx_pair <= (4 * ORX_WIDTH)'(junk.next());
      o_orx_over <= 2'(junk.next());
    end
    o_orx_valid <= valid;

    if (log_fd != 0) begin
      $fwrite(log_fd, "clk %0d %0d", period, i_orx_sel);
      foreach (pa[c]) begin
        for (int lane = 0; lane < 2; lane++) begin
          $fwrite(log_fd, " %0d %0d %.17g %.17g", dac_i[c][lane], dac_q[c][lane], pa_re[c][lane],
                  pa_im[c][lane]);
        end
      end
      $fwrite(log_fd, " %0d %0d %0d %0d %0d %0d %0d\n", valid, code_i[0], code_q[0], over[0],
              code_i[1], code_q[1], over[1]);
    end
  end

endmodule
