  // averaging gain of noise-only captures for L = 1 to 64, against the L = 1 capture
  task automatic test_noise_gain();
    err_e result;
    real energy[2];
    real sum_energy;
    real other_energy;
    real power;
    real single;
    real gain_db;
    real target_db;
    real worst;
    int repetitions;
    string figures;

    bring_up(8192, 0, 1, 1'b0, 1'b1, 20.0, 40, 1.0);
    tracing = 1'b0;
    u_plant.blank(1'b1);
    info("blank_gain", $sformatf("%.3f", u_plant.orx.blank_gain));

    // The two OBS banks hold L and L - 1 repetitions, and the capture is the
    // bank that the capture unit reads next. The first job after reset never
    // writes the other bank, which keeps its random power-up contents.
    single = 0.0;
    worst = 0.0;
    figures = "gain";
    for (int log2_l = 0; log2_l <= 6; log2_l++) begin
      repetitions = 1 << log2_l;
      reg_write(REG_ILC_CTRL, 32'd1 | (32'd1 << 6) | (32'(log2_l) << 8) | (32'd13 << 12));
      identify_to_update(400000, result);
      if (result != ERR_ABORTED || abort_phase >= 0) begin
        fail($sformatf("L = %0d: IDENTIFY ended with code %0d before its update pass", repetitions,
                       result));
        continue;
      end
      window_energy(CAP_MEM_OBS0, samples, energy[0]);
      window_energy(CAP_MEM_OBS1, samples, energy[1]);
      sum_energy = energy[u_dut.u_dpd.obs_bank];
      other_energy = energy[!u_dut.u_dpd.obs_bank];
      power = sum_energy / (real'(samples) * real'(repetitions) * real'(repetitions));
      if (log2_l == 0) single = power;
      gain_db = 10.0 * $log10(single / power);
      target_db = 10.0 * $log10(real'(repetitions));
      info($sformatf("noise_l%0d", repetitions), $sformatf("%.6e %.6e %.6e %.4f", sum_energy,
                                                           other_energy, power, gain_db));
      figures = {figures, $sformatf(" %.2f", gain_db)};
      if (log2_l == 0) continue;
      if ((gain_db - target_db < 0.0 ? target_db - gain_db : gain_db - target_db) >
          (worst < 0.0 ? -worst : worst)) begin
        worst = gain_db - target_db;
      end
      if (gain_db < target_db - 0.5 || gain_db > target_db + 0.5) begin
        fail($sformatf("L = %0d: averaging gain %.3f dB, expected %.3f dB within 0.5 dB", repetitions,
                       gain_db, target_db));
      end
    end
    finish($sformatf("%s dB for L = 1 to 64 against a single repetition's %.1f LSB^2, worst %.3f dB from 10 log10(L) (limit 0.5 dB)",
                     figures, single, worst), 1'b0);
  endtask
