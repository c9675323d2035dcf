typedef struct packed {
  longint unsigned first;
  logic [31:0] value;
} limit_change_t;

limit_change_t limit_history[MAX_CHAINS][$];

task automatic write_limit(int chain, int value);
  u_apb.write(chain_reg(chain, CH_PEAK_LIMIT), 32'(value));
  limit_history[chain].push_back('{first: u_apb.last_done, value: 32'(value)});
endtask

// register value in a cycle, -1 before the first logged write
function automatic int limit_at(int chain, longint unsigned at);
  int value;
  value = -1;
  foreach (limit_history[chain][k]) begin
    if (limit_history[chain][k].first <= at) value = int'(limit_history[chain][k].value);
  end
  return value;
endfunction

// whether the register changed within the latency before a cycle
function automatic bit limit_moves(int chain, longint unsigned at);
  foreach (limit_history[chain][k]) begin
    if (limit_history[chain][k].first + ACT_LATENCY + 1 > at && limit_history[chain][k].first <= at)
      return 1'b1;
  end
  return 1'b0;
endfunction

// Expected output of the pair present at the output in cycle at, for a
// limiter input and a guard stage that sit before_limit and before_guard
// clocks ahead of the output port.
function automatic bit expected_output(
    input int chain, input longint unsigned at, input int before_limit, input int before_guard,
    output logic valid, output pair_t pair, output bit fired, output bit scaled);
  record_t in_record;
  int lim;
  int lim_guard;
  int z_i;
  int z_q;
  int out_i;
  int out_q;
  valid  = 1'b0;
  pair   = '0;
  fired  = 1'b0;
  scaled = 1'b0;
  if (!input_at(chain, at - ACT_LATENCY, in_record)) return 1'b0;
  lim = limit_at(chain, at - longint'(before_limit));
  lim_guard = limit_at(chain, at - longint'(before_guard));
  if (lim < 0 || lim_guard < 0) return 1'b0;
  valid = in_record.valid;
  if (!valid) return 1'b1;
  for (int lane = 0; lane < 2; lane++) begin
    scaled |= limit(int'(in_record.pair[lane].i), int'(in_record.pair[lane].q), lim, z_i, z_q);
    fired |= guard(z_i, z_q, lim_guard, out_i, out_q);
    pair[lane].i = sample_t'(out_i);
    pair[lane].q = sample_t'(out_q);
  end
  return 1'b1;
endfunction

// mismatches of the logged outputs for one placement, up to a cap
function automatic int limit_mismatches(input int chain, input int before_limit,
                                        input int before_guard, input bit moving, input int cap,
                                        output int fired_pairs, output int checked);
  logic valid;
  pair_t pair;
  bit fired;
  bit scaled;
  int mismatches;
  mismatches = 0;
  fired_pairs = 0;
  checked = 0;
  foreach (sink[chain].log[n]) begin
    if (limit_moves(chain, sink[chain].log[n].cycle) != moving) continue;
    if (!expected_output(
            chain, sink[chain].log[n].cycle, before_limit, before_guard, valid, pair, fired, scaled
        ))
      continue;
    checked++;
    if (fired) fired_pairs++;
    if (sink[chain].log[n].valid != valid || sink[chain].log[n].pair != pair) begin
      mismatches++;
      if (mismatches >= cap) break;
    end
  end
  return mismatches;
endfunction

function automatic void report_limit_mismatches(int chain, int before_limit, int before_guard,
                                                bit moving);
  logic valid;
  pair_t pair;
  bit fired;
  bit scaled;
  int shown;
  shown = 0;
  foreach (sink[chain].log[n]) begin
    if (limit_moves(chain, sink[chain].log[n].cycle) != moving) continue;
    if (!expected_output(
            chain, sink[chain].log[n].cycle, before_limit, before_guard, valid, pair, fired, scaled
        ))
      continue;
    if (sink[chain].log[n].valid != valid || sink[chain].log[n].pair != pair) begin
      fail($sformatf(
           "chain %0d cycle %0d: out %0d %h, expected %0d %h (limit %0d, guard %0d)",
           chain,
           sink[chain].log[n].cycle,
           sink[chain].log[n].valid,
           sink[chain].log[n].pair,
           valid,
           pair,
           limit_at(
               chain, sink[chain].log[n].cycle - longint'(before_limit)
           ),
           limit_at(
               chain, sink[chain].log[n].cycle - longint'(before_guard)
           )
           ));
      if (++shown == 4) break;
    end
  end
endfunction

// port-level rules that need no placement: magnitude against the largest
// limit that can be in force, and scaled samples near the limit, not zeroed
function automatic int check_limit_rules(int chain);
  record_t in_record;
  record_t out_record;
  longint power;
  longint in_power;
  int highest;
  int lim;
  int scaled_samples;
  real ratio;
  scaled_samples = 0;
  foreach (sink[chain].log[n]) begin
    out_record = sink[chain].log[n];
    if (!out_record.valid) continue;
    if (!input_at(chain, out_record.cycle - ACT_LATENCY, in_record)) continue;
    highest = -1;
    for (int back = 0; back <= ACT_LATENCY + 1; back++) begin
      lim = limit_at(chain, out_record.cycle - longint'(back));
      if (lim > highest) highest = lim;
    end
    if (highest < 0) continue;
    for (int lane = 0; lane < 2; lane++) begin
      power = longint'(out_record.pair[lane].i) * out_record.pair[lane].i
              + longint'(out_record.pair[lane].q) * out_record.pair[lane].q;
      if (power > longint'(highest) * highest) begin
        fail($sformatf(
             "chain %0d cycle %0d lane %0d: magnitude %.1f over every limit in force (%0d)",
             chain,
             out_record.cycle,
             lane,
             $sqrt(
                 real'(power)
             ),
             highest
             ));
      end
      if (limit_moves(chain, out_record.cycle)) continue;
      lim = limit_at(chain, out_record.cycle);
      in_power = longint'(in_record.pair[lane].i) * in_record.pair[lane].i
                 + longint'(in_record.pair[lane].q) * in_record.pair[lane].q;
      if (lim >= 4096 && in_power > longint'(lim) * lim) begin
        scaled_samples++;
        ratio = $sqrt(real'(power)) / real'(lim);
        if (ratio < 0.98) begin
          fail($sformatf(
               "chain %0d cycle %0d lane %0d: over-limit sample %0d,%0d left at %.3f of the limit %0d",
               chain,
               out_record.cycle,
               lane,
               in_record.pair[lane].i,
               in_record.pair[lane].q,
               ratio,
               lim
               ));
        end
      end
    end
  end
  return scaled_samples;
endfunction

// samples spread evenly in magnitude up to the corner of full scale, with
// the corners and the samples next to each limit first
function automatic void fill_limit_traffic(int chain, int pairs, int limits[$]);
  ozk_random random;
  real radius;
  real angle;
  int values[$];
  pair_t pair;
  random = new(64'h7EA4_0000 + 64'(chain));
  values = '{32767, -32768, 0, 1, -1};
  foreach (values[a]) begin
    foreach (values[b]) begin
      pair[0] = '{i: sample_t'(values[a]), q: sample_t'(values[b])};
      pair[1] = '{i: sample_t'(values[b]), q: sample_t'(values[a])};
      driver[chain].directed.push_back(pair);
    end
  end
  foreach (limits[k]) begin
    for (int delta = -2; delta <= 2; delta++) begin
      if (limits[k] + delta > 32767) continue;
      pair[0] = '{i: sample_t'(limits[k] + delta), q: sample_t'(0)};
      pair[1] = '{i: sample_t'(0), q: sample_t'(-limits[k] - delta)};
      driver[chain].directed.push_back(pair);
    end
  end
  for (int p = driver[chain].directed.size(); p < pairs; p++) begin
    for (int lane = 0; lane < 2; lane++) begin
      radius = 46341.0 * random.unit();
      angle = 2.0 * PI * random.unit();
      pair[lane].i = sample_t'(clamp16($floor(radius * $cos(angle) + 0.5)));
      pair[lane].q = sample_t'(clamp16($floor(radius * $sin(angle) + 0.5)));
    end
    driver[chain].directed.push_back(pair);
  end
endfunction

function automatic int clamp16(real value);
  if (value > 32767.0) return 32767;
  if (value < -32768.0) return -32768;
  return int'(value);
endfunction

task automatic test_peak_limit();
  int first_limit[4] = '{20000, 16384, 30000, 12000};
  int guard_before[CHAINS];
  int predicted[CHAINS];
  logic [31:0] data;
  int fired_pairs;
  int checked;
  int stable_checked;
  int moving_checked;
  int scaled_samples;
  int mismatches;
  int placements;
  int placed_limit;
  int placed_guard;
  int fewest;
  int most;
  int total_fired;
  int limits[$];
  string figures;
  bit fits_chain[ACT_LATENCY+1][ACT_LATENCY+1];
  bit fits_all[ACT_LATENCY+1][ACT_LATENCY+1];
  int common;

  fits_all = '{default: 1'b1};
  foreach (driver[c]) begin
    u_apb.read(chain_reg(c, CH_GUARD_COUNT), data);
    guard_before[c] = int'(data);
    if (data != 0) fail($sformatf("chain %0d: guard count %0d after reset", c, data));
    write_limit(c, first_limit[c]);
    limits = '{first_limit[c], 12000, 8192, 9000, 6000, 5000};
    fill_limit_traffic(c, 5000, limits);
    driver[c].source = SOURCE_QUEUE;
    driver[c].valid_percent = 90;
  end

  repeat (2) @(posedge clk);
  start_logs();

  // lowered, raised and back-to-back writes in mid-traffic
  repeat (1500) @(posedge clk);
  write_limit(0, 12000);
  if (CHAINS > 1) begin
    repeat (500) @(posedge clk);
    write_limit(1, 8192);
  end
  if (CHAINS > 2) begin
    repeat (500) @(posedge clk);
    write_limit(2, 32767);
    repeat (500) @(posedge clk);
    write_limit(3, 9000);
    write_limit(3, 6000);
  end
  repeat (500) @(posedge clk);
  write_limit(0, 5000);
  if (CHAINS > 1) write_limit(1, 40000);

  while (driver[0].directed.size() != 0) @(posedge clk);
  repeat (2 * ACT_LATENCY_LIMIT) @(posedge clk);
  stop_logs();

  stable_checked = 0;
  moving_checked = 0;
  scaled_samples = 0;
  total_fired = 0;
  figures = "";
  foreach (driver[c]) begin
    if (driver[c].directed.size() != 0) fail($sformatf("chain %0d: traffic left unsent", c));

    // outputs away from a limit change do not depend on where the stages sit
    mismatches = limit_mismatches(c, 0, 0, 1'b0, 1000000, fired_pairs, checked);
    stable_checked += checked;
    predicted[c] = fired_pairs;
    if (mismatches != 0) begin
      fail($sformatf("chain %0d: %0d outputs differ from the limiter arithmetic", c, mismatches));
      report_limit_mismatches(c, 0, 0, 1'b0);
    end
    if (fired_pairs != 0)
      fail($sformatf("chain %0d: guard fires %0d times at a steady limit", c, fired_pairs));

    // Near a change the result depends on where the limiter input and the
    // guard sit, which the ports do not show, so every placement with the
    // guard after the limiter input is tried.
    placements = 0;
    fewest = -1;
    most = -1;
    fits_chain = '{default: 1'b0};
    for (int before_guard = 0; before_guard <= ACT_LATENCY; before_guard++) begin
      for (int before_limit = before_guard + 1; before_limit <= ACT_LATENCY; before_limit++) begin
        if (limit_mismatches(
                c, before_limit, before_guard, 1'b1, 1, fired_pairs, checked
            ) == 0) begin
          if (placements == 0) begin
            placed_limit = before_limit;
            placed_guard = before_guard;
            moving_checked += checked;
            fewest = fired_pairs;
            most   = fired_pairs;
          end
          if (fired_pairs < fewest) fewest = fired_pairs;
          if (fired_pairs > most) most = fired_pairs;
          fits_chain[before_guard][before_limit] = 1'b1;
          placements++;
        end
      end
    end
    if (placements == 0) begin
      fail($sformatf("chain %0d: no placement of limiter and guard explains the outputs", c));
      report_limit_mismatches(c, ACT_LATENCY - 8, 2, 1'b1);
    end

    foreach (fits_all[g, l]) fits_all[g][l] &= fits_chain[g][l];
    scaled_samples += check_limit_rules(c);
    u_apb.read(chain_reg(c, CH_GUARD_COUNT), data);
    if (placements != 0 && (int'(data) < predicted[c] + fewest || int'(data) > predicted[c] + most))
      begin
      fail($sformatf("chain %0d: CH_GUARD_COUNT %0d, predicted %0d", c, data, predicted[c] + fewest
           ));
    end
    if (placements != 0) predicted[c] += fewest;
    total_fired += predicted[c];
    figures = {figures, $sformatf(" %0d/%0d", data, predicted[c])};
    if (c == 0 && placements != 0) begin
      $display(
          "chain 0: limiter input %0d and guard %0d clocks before the output explain it (%0d placements fit)",
          placed_limit, placed_guard, placements);
    end
  end

  // every chain is the same pipeline, so one placement must explain them all
  common = 0;
  foreach (fits_all[g, l]) common += int'(fits_all[g][l]);
  if (common == 0) fail("no single placement of limiter and guard explains every chain");

  finish($sformatf(
         "%0d pairs at a steady limit and %0d near a change equal the limiter arithmetic, %0d scaled samples within 2%% of the limit, guard count read/predicted%s",
         stable_checked,
         moving_checked,
         scaled_samples,
         figures
         ));
endtask
