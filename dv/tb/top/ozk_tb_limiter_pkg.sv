package ozk_tb_limiter_pkg;

  localparam int INSCRIBED = 46340;

  // floor(2^20 / sqrt(j + 1)), corrected to the exact integer floor
  function automatic longint rsq(int j);
    longint r;
    longint limit;
    limit = 64'd1 << 40;
    r = longint'($floor(1048576.0 / $sqrt(real'(j + 1))));
    while (r * r * longint'(j + 1) > limit) r--;
    while ((r + 1) * (r + 1) * longint'(j + 1) <= limit) r++;
    return r;
  endfunction

  function automatic int clz32(longint unsigned value);
    for (int b = 31; b >= 0; b--) begin
      if (value[b]) return 31 - b;
    end
    return 32;
  endfunction

  function automatic int trunc_scale(int value, longint scale);
    longint product;
    product = longint'(value) * scale;
    return int'(product / 65536);
  endfunction

  // limiter stage on one sample, returns 1 when the sample was scaled
  function automatic bit limit(input int y_i, input int y_q, input int lim, output int z_i,
                               output int z_q);
    longint unsigned power;
    longint unsigned normalized;
    longint s;
    int e;
    int j;
    power = longint'(y_i * y_i) + longint'(y_q * y_q);
    if (power <= longint'(lim) * longint'(lim)) begin
      z_i = y_i;
      z_q = y_q;
      return 1'b0;
    end
    e = clz32(power) / 2;
    normalized = power << (2 * e);
    j = int'(normalized >> 24);
    s = ((longint'(lim) * rsq(j)) << e) >> 16;
    if (s > 65535) s = 65535;
    z_i = trunc_scale(y_i, s);
    z_q = trunc_scale(y_q, s);
    return 1'b1;
  endfunction

  // guard stage on one sample, returns 1 when it clamps
  function automatic bit guard(input int z_i, input int z_q, input int lim, output int out_i,
                               output int out_q);
    int q;
    out_i = z_i;
    out_q = z_q;
    if (longint'(z_i) * z_i + longint'(z_q) * z_q <= longint'(lim) * lim) return 1'b0;
    q = int'((longint'(lim) * INSCRIBED) >> 16);
    if (out_i > q) out_i = q;
    if (out_i < -q) out_i = -q;
    if (out_q > q) out_q = q;
    if (out_q < -q) out_q = -q;
    return 1'b1;
  endfunction

endpackage
