// THERMAL STEP PREDICTION FROM THE TEMPERATURE SAMPLES AT THE PORTS
// Validation, smoothing and step rule of one DIMM stream each; cycle n holds k(n).
class tq_therm_check;
  // active TT_* and thermal fields
  logic [15:0] mask = 16'hFFFF;
  int t_min = -640, t_max = 2000, slew = 80;
  int stale = 32768, stuck = 255, bad_run = 4, good_run = 8;
  int up[THERM_STEPS] = '{1280, 1360, 1440, 1520};
  int hyst = 32;
  int safe_step = 4;
  int temp_high = 'h550;

  localparam int TAPS = 12;
  int coef[TAPS] = '{6, 17, 49, 100, 152, 188, 188, 152, 100, 49, 17, 6};

  // stream state
  bit healthy[NUM_DIMMS], ref_valid[NUM_DIMMS], armed[NUM_DIMMS], stale_fired[NUM_DIMMS];
  int reference[NUM_DIMMS], run[NUM_DIMMS], last_passed[NUM_DIMMS];
  int bad_count[NUM_DIMMS], good_count[NUM_DIMMS];
  longint last_sample[NUM_DIMMS];
  int line[NUM_DIMMS][TAPS];

  // telem_if as predicted, by cycle
  bit lost_at[NUM_DIMMS][longint];
  int filt_at[NUM_DIMMS][longint];
  bit lost_now[NUM_DIMMS];
  bit hot_at[NUM_DIMMS][longint];  // lost or last used sample above TEMP_HIGH, by cycle
  bit hot_now[NUM_DIMMS];

  // steps by cycle
  int step[NUM_DIMMS];
  int step_at[NUM_DIMMS][longint];
  bit lost_hist[NUM_DIMMS][longint];
  longint n_samples, n_rejected, n_clamped;

  function new();
    foreach (healthy[d]) begin
      healthy[d] = 1'b0;
      ref_valid[d] = 1'b0;
      armed[d] = 1'b0;
      stale_fired[d] = 1'b0;
      run[d] = 0;
      bad_count[d] = 0;
      good_count[d] = 0;
      lost_now[d] = 1'b1;
      hot_now[d] = 1'b1;
      step[d] = 0;
      foreach (line[d][k]) line[d][k] = 0;
    end
  endfunction

  static function int signed16(logic [15:0] v);
    return int'($signed(v));
  endfunction

  // Round half to even of x / 1024
  static function int rescale(longint x);
    longint q = x >>> 10;
    longint r = x - (q << 10);
    if (r > 512 || (r == 512 && q[0])) q++;
    return int'(q);
  endfunction

  // Sample strobed in cycle t
  function void sample(longint t, int d, logic [15:0] value, logic [15:0] status);
    int v = signed16(value);
    bit used = 1'b0;
    n_samples++;
    armed[d] = 1'b1;
    stale_fired[d] = 1'b0;
    last_sample[d] = t;

    if ((status & mask) == 0 && v >= t_min && v <= t_max) begin
      if (run[d] > 0 && v == last_passed[d]) begin
        if (run[d] < 255) run[d]++;
      end else run[d] = 1;
      last_passed[d] = v;
      if (run[d] < stuck) begin
        used = 1'b1;
        if (ref_valid[d] && v > reference[d] + slew) begin
          v = reference[d] + slew;
          n_clamped++;
        end else if (ref_valid[d] && v < reference[d] - slew) begin
          v = reference[d] - slew;
          n_clamped++;
        end
      end
    end

    if (used) begin
      longint acc = 0;
      bit restart = !ref_valid[d];  // a used sample with no reference restarts the filter
      reference[d] = v;
      ref_valid[d] = 1'b1;
      bad_count[d] = 0;
      if (good_count[d] < 255) good_count[d]++;
      if (good_count[d] >= good_run) healthy[d] = 1'b1;
      for (int k = TAPS - 1; k > 0; k--) line[d][k] = restart ? v : line[d][k-1];
      line[d][0] = v;
      foreach (coef[k]) acc += longint'(coef[k]) * longint'(line[d][k]);
      filt_at[d][t + 6] = rescale(acc);
    end else begin
      n_rejected++;
      good_count[d] = 0;
      if (bad_count[d] < 255) bad_count[d]++;
      if (bad_count[d] >= bad_run) begin
        healthy[d] = 1'b0;
        ref_valid[d] = 1'b0;
      end
    end
    lost_at[d][t + 2] = !healthy[d];
    hot_at[d][t + 2] = !healthy[d] || (ref_valid[d] && reference[d] > temp_high);
  endfunction

  function int step_of(int d, int temp, int k);
    int hi = 0, lo = 0;
    for (int j = 1; j <= THERM_STEPS; j++) begin
      if (temp >= up[j-1]) hi = j;
      if (temp >= up[j-1] - hyst) lo = j;
    end
    return hi > (k < lo ? k : lo) ? hi : (k < lo ? k : lo);
  endfunction

  // End of cycle n: telem_if of cycle n gives k(n+1)
  function void end_cycle(longint n);
    foreach (step[d]) begin
      if (armed[d] && !stale_fired[d] && n == last_sample[d] + stale + 2) begin
        stale_fired[d] = 1'b1;
        healthy[d] = 1'b0;
        ref_valid[d] = 1'b0;
        good_count[d] = 0;
        lost_at[d][n] = 1'b1;
        hot_at[d][n] = 1'b1;
      end
      if (hot_at[d].exists(n)) begin
        hot_now[d] = hot_at[d][n];
        hot_at[d].delete(n);
      end
      if (lost_at[d].exists(n)) begin
        lost_now[d] = lost_at[d][n];
        lost_at[d].delete(n);
      end
      step_at[d][n] = step[d];
      lost_hist[d][n] = lost_now[d];
      lost_hist[d].delete(n - 64);
      if (lost_now[d]) step[d] = safe_step > 4 ? 4 : safe_step;
      else if (filt_at[d].exists(n)) step[d] = step_of(d, filt_at[d][n], step[d]);
      filt_at[d].delete(n);
      step_at[d].delete(n - 64);
    end
  endfunction

  function bit lost_between(int d, bit value, longint a, longint b);
    for (longint c = a; c <= b; c++) if (lost_hist[d].exists(c) && lost_hist[d][c] == value) return 1;
    return 0;
  endfunction

  // A read that returned value may have sampled any cycle from a back to b
  function bit seen_between(int d, int value, longint a, longint b);
    for (longint c = a; c <= b; c++) if (step_at[d].exists(c) && step_at[d][c] == value) return 1;
    return 0;
  endfunction
endclass
