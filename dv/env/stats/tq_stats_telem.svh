// TELEMETRY CHECK OF ONE STREAM
// Power is unsigned, temperature signed. The caller passes values already converted to int.
class tq_stats_stream;
  int mask, min, max, slew, stale, stuck, bad_run, good_run;

  bit ref_valid;
  int ref_value;
  bit prev_valid;
  int prev;
  int run;
  int bad, good;
  bit healthy;
  bit armed;
  bit restart;  // the last sample was used with no reference, so it restarts the filter
  longint last_strobe;

  function new();
    reset();
  endfunction

  function void reset();
    ref_valid = 1'b0;
    prev_valid = 1'b0;
    run = 0;
    bad = 0;
    good = 0;
    healthy = 1'b0;
    armed = 1'b0;
    last_strobe = -1;
  endfunction

  // Returns the reject reason (-1 when used as is) and the value that was used
  function int check(longint strobe, int value, int status, output int used);
    int reason = -1;
    armed = 1'b1;
    last_strobe = strobe;
    used = value;
    restart = 1'b0;
    if ((status & mask) != 0) reason = REJ_STATUS;
    else if (value < min || value > max) reason = REJ_RANGE;
    else begin
      run = prev_valid && value == prev ? (run < 255 ? run + 1 : 255) : 1;
      prev = value;
      prev_valid = 1'b1;
      if (run >= stuck) reason = REJ_STUCK;
      else if (ref_valid && (value > ref_value + slew || value < ref_value - slew)) begin
        reason = REJ_SLEW;
        used = value > ref_value ? ref_value + slew : ref_value - slew;
      end
    end

    if (reason inside {REJ_STATUS, REJ_RANGE, REJ_STUCK}) begin
      good = 0;
      if (bad < 255) bad++;
      if (bad >= bad_run) begin
        healthy = 1'b0;
        ref_valid = 1'b0;
      end
    end else begin
      restart = !ref_valid;
      bad = 0;
      if (good < 255) good++;
      ref_value = used;
      ref_valid = 1'b1;
      if (good >= good_run) healthy = 1'b1;
    end
    return reason;
  endfunction

  function void expire();
    healthy = 1'b0;
    ref_valid = 1'b0;
    good = 0;
    armed = 1'b0;
  endfunction
endclass

// SMOOTHING FILTER AND THERMAL STEP OF ONE DIMM
class tq_stats_dimm;
  static int coef[12] = '{6, 17, 49, 100, 152, 188, 188, 152, 100, 49, 17, 6};
  int history[12];
  int step;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (history[k]) history[k] = 0;
    step = 0;
  endfunction

  // Round to nearest, ties to even. A restart fills the history with x.
  function int filter(int x, bit restart);
    longint sum = 0, q, r;
    for (int k = 11; k > 0; k--) history[k] = restart ? x : history[k-1];
    history[0] = x;
    foreach (history[k]) sum += longint'(coef[k]) * history[k];
    q = sum >>> 10;
    r = sum - q * 1024;
    if (r > 512 || (r == 512 && q[0])) q++;
    return int'(q);
  endfunction

  static function int next_step(int k, int t, int up_thr[4], int hyst);
    int up = 0, down = 0;
    for (int j = 1; j <= 4; j++) begin
      if (t >= up_thr[j-1]) up = j;
      if (t >= up_thr[j-1] - hyst) down = j;
    end
    return up > (k < down ? k : down) ? up : (k < down ? k : down);
  endfunction
endclass
