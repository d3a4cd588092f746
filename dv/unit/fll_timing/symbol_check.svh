// ============================================================================
// symbol_check.svh : per-strobe symbol, eye and count checks
// ============================================================================
// Included inside the output block of the lock and chain testbenches, whose
// state names it uses.
if (reacq_at > 0 && n >= 4 * reacq_at && reacq_strobe[ch] < 0) reacq_strobe[ch] = strobes[ch];
settled = (strobes[ch] >= LOCK_SYMS) &&
    (reacq_strobe[ch] < 0 || strobes[ch] >= reacq_strobe[ch] + relock_syms);
if (!settled) begin
  last_symbol[ch] = -1;
end else if (k < nsym - 2) begin
  if (last_symbol[ch] >= 0 && k != last_symbol[ch] + 1) begin
    errors = errors + 1;
    $error("seed %0d ch %0d cycle %0d: strobe %0d at symbol %0d, expected %0d", seed, ch,
           cycle, strobes[ch], k, last_symbol[ch] + 1);
  end
  if ((value > 0.0) != symbols[ch][k]) begin
    errors = errors + 1;
    $error("seed %0d ch %0d cycle %0d: symbol %0d sign, expected %0d, seen %f", seed, ch,
           cycle, k, symbols[ch][k], value);
  end
  amplitude_sum[ch] = amplitude_sum[ch] + (value < 0.0 ? -value : value);
  amplitude_cnt[ch] = amplitude_cnt[ch] + 1;
  if ((value < 0.0 ? -value : value) < eye_min[ch])
    eye_min[ch] = (value < 0.0 ? -value : value);
  last_symbol[ch] = k;
end
// Symbol count from strobe 100, restarted after a reacquire
if (!settled || (reacq_at > 0 && reacq_strobe[ch] < 0 && n >= 4 * reacq_at - 8)) begin
  count_start[ch] = -1;
end else if (strobes[ch] >= 100 && count_start[ch] < 0) begin
  count_start[ch]   = strobes[ch];
  count_first_n[ch] = n;
end
count_last_n[ch] = n;
strobes[ch] = strobes[ch] + 1;
