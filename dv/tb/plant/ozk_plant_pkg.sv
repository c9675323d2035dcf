package ozk_plant_pkg;

  localparam real PI = 3.14159265358979323846;
  localparam longint unsigned GOLDEN = 64'h9E37_79B9_7F4A_7C15;
  localparam int PA_TAPS = 4;
  localparam int FRAC_HALF = 12;
  localparam int FRAC_TAPS = 2 * FRAC_HALF;
  localparam int HISTORY = 1024;
  localparam longint unsigned HISTORY_MASK = 64'(HISTORY - 1);

  // counter-based random numbers, so that any sample can be regenerated alone
  function automatic longint unsigned mix64(longint unsigned value);
    longint unsigned z;
    z = value;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic real uniform(longint unsigned seed, longint unsigned index);
    longint unsigned z;
    z = mix64(seed + (index + 1) * GOLDEN);
    return (real'(z >> 11) + 1.0) / 9007199254740992.0;
  endfunction

  function automatic void gaussian(input longint unsigned seed, input longint unsigned index,
                                   output real re, output real im);
    real radius;
    real angle;
    radius = $sqrt(-2.0 * $ln(uniform(seed, 2 * index)));
    angle = 2.0 * PI * uniform(seed, 2 * index + 1);
    re = radius * $cos(angle);
    im = radius * $sin(angle);
  endfunction

  // sequential generator for stimulus
  class ozk_random;
    longint unsigned seed;
    longint unsigned count;

    function new(longint unsigned seed_value);
      seed  = seed_value;
      count = 0;
    endfunction

    function longint unsigned next();
      count++;
      return mix64(seed + count * GOLDEN);
    endfunction

    function int range(int low, int high);
      return low + int'(next() % longint'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction

    function real unit();
      count++;
      return uniform(seed, count);
    endfunction
  endclass

  // Wiener-Hammerstein PA: input filter, Rapp AM/AM with Saleh AM/PM, output
  // filter, then a slow thermal gain and phase. With polynomial set, a memory
  // polynomial of two taps replaces the first three stages.
  class ozk_pa;
    real gain;
    real saturation;
    real smoothness;
    real pm_alpha;
    real pm_beta;
    real in_re[PA_TAPS];
    real in_im[PA_TAPS];
    real out_re[PA_TAPS];
    real out_im[PA_TAPS];
    real drift_gain_db;
    real drift_phase_deg;
    real drift_gain_target;
    real drift_phase_target;
    real drift_rate;
    bit polynomial;
    real poly_re[4];
    real poly_im[4];

    real x_re[PA_TAPS];
    real x_im[PA_TAPS];
    real w_re[PA_TAPS];
    real w_im[PA_TAPS];

    function new();
      gain = 1.0;
      saturation = 0.8;
      smoothness = 2.0;
      pm_alpha = 0.8;
      pm_beta = 2.0;
      foreach (in_re[k]) begin
        in_re[k]  = 0.0;
        in_im[k]  = 0.0;
        out_re[k] = 0.0;
        out_im[k] = 0.0;
      end
      in_re[0] = 1.0;
      in_re[1] = 0.12;
      in_im[1] = -0.05;
      in_re[2] = 0.02;
      in_im[2] = 0.03;
      out_re[0] = 1.0;
      out_re[1] = -0.06;
      out_im[1] = 0.04;
      drift_gain_db = 0.0;
      drift_phase_deg = 0.0;
      drift_gain_target = 0.0;
      drift_phase_target = 0.0;
      drift_rate = 0.0;
      polynomial = 1'b0;
      foreach (poly_re[k]) begin
        poly_re[k] = 0.0;
        poly_im[k] = 0.0;
      end
      clear();
    endfunction

    // y(n) = x(n) (1 + a1 |x(n)|^2 + a2 |x(n)|^4) + x(n-1) (b0 + b1 |x(n-1)|^2),
    // coefficients in the order a1, a2, b0, b1
    function void set_polynomial(real re[4], real im[4]);
      polynomial = 1'b1;
      poly_re = re;
      poly_im = im;
    endfunction

    function void memory_polynomial(output real z_re, output real z_im);
      real p0;
      real p1;
      real f_re;
      real f_im;
      p0 = x_re[0] * x_re[0] + x_im[0] * x_im[0];
      p1 = x_re[1] * x_re[1] + x_im[1] * x_im[1];
      f_re = 1.0 + poly_re[0] * p0 + poly_re[1] * p0 * p0;
      f_im = poly_im[0] * p0 + poly_im[1] * p0 * p0;
      z_re = x_re[0] * f_re - x_im[0] * f_im;
      z_im = x_re[0] * f_im + x_im[0] * f_re;
      f_re = poly_re[2] + poly_re[3] * p1;
      f_im = poly_im[2] + poly_im[3] * p1;
      z_re += x_re[1] * f_re - x_im[1] * f_im;
      z_im += x_re[1] * f_im + x_im[1] * f_re;
    endfunction

    function void clear();
      foreach (x_re[k]) begin
        x_re[k] = 0.0;
        x_im[k] = 0.0;
        w_re[k] = 0.0;
        w_im[k] = 0.0;
      end
    endfunction

    // drift towards a target with a time constant in samples
    function void drift(real gain_db, real phase_deg, real tau_samples);
      drift_gain_target = gain_db;
      drift_phase_target = phase_deg;
      drift_rate = tau_samples > 1.0 ? 1.0 / tau_samples : 1.0;
    endfunction

    function void step(real gain_db, real phase_deg);
      drift_gain_db = gain_db;
      drift_phase_deg = phase_deg;
      drift_gain_target = gain_db;
      drift_phase_target = phase_deg;
    endfunction

    function void wiener_hammerstein(output real z_re, output real z_im);
      real v_re;
      real v_im;
      real r;
      real a;
      real phi;
      real c;
      real s;

      // input filter
      v_re = 0.0;
      v_im = 0.0;
      for (int k = 0; k < PA_TAPS; k++) begin
        v_re += in_re[k] * x_re[k] - in_im[k] * x_im[k];
        v_im += in_re[k] * x_im[k] + in_im[k] * x_re[k];
      end

      // static AM/AM and AM/PM
      r = $sqrt(v_re * v_re + v_im * v_im);
      if (r > 0.0) begin
        a = gain * r /
            $pow(1.0 + $pow(gain * r / saturation, 2.0 * smoothness), 1.0 / (2.0 * smoothness));
        phi = pm_alpha * r * r / (1.0 + pm_beta * r * r);
        c = $cos(phi);
        s = $sin(phi);
        w_re[0] = a / r * (v_re * c - v_im * s);
        w_im[0] = a / r * (v_re * s + v_im * c);
      end else begin
        w_re[0] = 0.0;
        w_im[0] = 0.0;
      end

      // output filter
      z_re = 0.0;
      z_im = 0.0;
      for (int k = 0; k < PA_TAPS; k++) begin
        z_re += out_re[k] * w_re[k] - out_im[k] * w_im[k];
        z_im += out_re[k] * w_im[k] + out_im[k] * w_re[k];
      end
    endfunction

    function void process(input real re, input real im, output real y_re, output real y_im);
      real z_re;
      real z_im;
      real g;
      real p;

      for (int k = PA_TAPS - 1; k > 0; k--) begin
        x_re[k] = x_re[k-1];
        x_im[k] = x_im[k-1];
        w_re[k] = w_re[k-1];
        w_im[k] = w_im[k-1];
      end
      x_re[0] = re;
      x_im[0] = im;
      if (polynomial) memory_polynomial(z_re, z_im);
      else wiener_hammerstein(z_re, z_im);

      // thermal drift
      drift_gain_db = (1.0 - drift_rate) * drift_gain_db + drift_rate * drift_gain_target;
      drift_phase_deg = (1.0 - drift_rate) * drift_phase_deg + drift_rate * drift_phase_target;
      g = $pow(10.0, drift_gain_db / 20.0);
      p = drift_phase_deg * PI / 180.0;
      y_re = g * (z_re * $cos(p) - z_im * $sin(p));
      y_im = g * (z_re * $sin(p) + z_im * $cos(p));
    endfunction
  endclass

  // observation receiver over the PA outputs of every chain
  class ozk_orx;
    int width;
    int delay;
    real frac;
    real gain;
    real phase_deg;
    real snr_db;
    real signal_rms;
    longint unsigned seed;
    real blank_gain;
    bit blanked;
    real taps[FRAC_TAPS];

    real hist_re[];
    real hist_im[];

    function new(int chains, int width_bits);
      width = width_bits;
      delay = 40;
      gain = 1.0;
      phase_deg = 0.0;
      snr_db = 40.0;
      signal_rms = 0.25;
      seed = 64'd1;
      blank_gain = 0.0;
      blanked = 1'b0;
      hist_re = new[chains * HISTORY];
      hist_im = new[chains * HISTORY];
      foreach (hist_re[n]) begin
        hist_re[n] = 0.0;
        hist_im[n] = 0.0;
      end
      set_frac(0.0);
    endfunction

    // Blackman-Harris windowed sinc, normalized to unity gain at DC
    function void set_frac(real mu);
      real t;
      real w;
      real sum;
      frac = mu;
      sum  = 0.0;
      for (int k = 0; k < FRAC_TAPS; k++) begin
        t = real'(k - FRAC_HALF + 1) - mu;
        if (t > -real'(FRAC_HALF) && t < real'(FRAC_HALF)) begin
          w = 0.35875 + 0.48829 * $cos(PI * t / FRAC_HALF) +
              0.14128 * $cos(2.0 * PI * t / FRAC_HALF) + 0.01168 * $cos(3.0 * PI * t / FRAC_HALF);
        end else begin
          w = 0.0;
        end
        taps[k] = (t == 0.0 ? 1.0 : $sin(PI * t) / (PI * t)) * w;
        sum += taps[k];
      end
      foreach (taps[k]) taps[k] = taps[k] / sum;
    endfunction

    function void push(int chain, longint unsigned index, real re, real im);
      int slot;
      slot = chain * HISTORY + int'(index & HISTORY_MASK);
      hist_re[slot] = re;
      hist_im[slot] = im;
    endfunction

    // one ADC sample of the selected chain, code and overrange flag
    function void sample (input int chain, input longint unsigned index, output int code_i,
                          output int code_q, output bit over);
      real s_re;
      real s_im;
      real t_re;
      real t_im;
      real c;
      real s;
      real n_re;
      real n_im;
      real sigma;
      real full;
      longint unsigned at;
      int slot;

      s_re = 0.0;
      s_im = 0.0;
      for (int k = 0; k < FRAC_TAPS; k++) begin
        at   = index - longint'(delay) - longint'(k - FRAC_HALF + 1);
        slot = chain * HISTORY + int'(at & HISTORY_MASK);
        s_re += taps[k] * hist_re[slot];
        s_im += taps[k] * hist_im[slot];
      end

      c = gain * $cos(phase_deg * PI / 180.0);
      s = gain * $sin(phase_deg * PI / 180.0);
      if (blanked) begin
        c *= blank_gain;
        s *= blank_gain;
      end
      t_re = s_re * c - s_im * s;
      t_im = s_re * s + s_im * c;

      if (snr_db < 200.0) begin
        gaussian(seed, index, n_re, n_im);
        sigma = signal_rms / $sqrt(2.0 * $pow(10.0, snr_db / 10.0));
        t_re += sigma * n_re;
        t_im += sigma * n_im;
      end

      full   = real'(1 << (width - 1));
      over   = 1'b0;
      code_i = quantize(t_re * full, width, over);
      code_q = quantize(t_im * full, width, over);
    endfunction

    // round half up and saturate, setting over only on a clip
    static function int quantize(real value, int width_bits, inout bit over);
      real rounded;
      real top;
      rounded = $floor(value + 0.5);
      top = real'(1 << (width_bits - 1));
      if (rounded > top - 1.0) begin
        over = 1'b1;
        return (1 << (width_bits - 1)) - 1;
      end
      if (rounded < -top) begin
        over = 1'b1;
        return -(1 << (width_bits - 1));
      end
      return int'(rounded);
    endfunction
  endclass

endpackage
