// input of a chain in a cycle, from the driver log
function automatic bit input_at(int chain, longint unsigned at, output record_t record);
  longint unsigned first;
  record = '0;
  if (driver[chain].log.size() == 0) return 1'b0;
  first = driver[chain].log[0].cycle;
  if (at < first || at >= first + longint'(driver[chain].log.size())) return 1'b0;
  record = driver[chain].log[at-first];
  return 1'b1;
endfunction

function automatic void start_logs();
  foreach (driver[c]) begin
    driver[c].log.delete();
    driver[c].logging = 1'b1;
    sink[c].log.delete();
    sink[c].logging = 1'b1;
  end
endfunction

function automatic void stop_logs();
  foreach (driver[c]) begin
    driver[c].logging = 1'b0;
    sink[c].logging   = 1'b0;
  end
endfunction

// Smallest delay at which every logged output equals the input, or -1.
// At least 16 valid pairs must line up for a delay to count.
function automatic int find_latency(int chain, int longest);
  record_t in_record;
  record_t out_record;
  int matched;
  bit good;
  for (int delay = 0; delay <= longest; delay++) begin
    matched = 0;
    good = 1'b1;
    foreach (sink[chain].log[n]) begin
      out_record = sink[chain].log[n];
      if (out_record.cycle < longint'(delay)) continue;
      if (!input_at(chain, out_record.cycle - longint'(delay), in_record)) continue;
      if (out_record.valid != in_record.valid
            || (in_record.valid && out_record.pair != in_record.pair)) begin
        good = 1'b0;
        break;
      end
      if (in_record.valid) matched++;
    end
    if (good && matched >= 16) return delay;
  end
  return -1;
endfunction

// Every logged output against the input delay clocks earlier, in bypass
// with the limit out of reach; returns the valid pairs compared.
function automatic int check_passthrough(int chain, int delay);
  record_t in_record;
  record_t out_record;
  int compared;
  int mismatches;
  compared   = 0;
  mismatches = 0;
  foreach (sink[chain].log[n]) begin
    out_record = sink[chain].log[n];
    if (!input_at(chain, out_record.cycle - longint'(delay), in_record)) continue;
    if (out_record.valid != in_record.valid
          || out_record.pair != (in_record.valid ? in_record.pair : pair_t'(0))) begin
      mismatches++;
      if (mismatches <= 5) begin
        fail($sformatf(
             "chain %0d cycle %0d: out %0d %h, expected %0d %h",
             chain,
             out_record.cycle,
             out_record.valid,
             out_record.pair,
             in_record.valid,
             in_record.pair
             ));
      end
    end
    if (in_record.valid) compared++;
  end
  if (mismatches > 5) fail($sformatf("chain %0d: %0d mismatches in all", chain, mismatches));
  return compared;
endfunction
