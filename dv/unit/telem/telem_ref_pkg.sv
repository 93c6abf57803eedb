// Reference model of tq_telem, written from the telemetry section of the specification.
package telem_ref_pkg;

  localparam int NUM_REASONS = 5;
  localparam int STATUS = 0;
  localparam int RANGE = 1;
  localparam int SLEW = 2;
  localparam int STUCK = 3;
  localparam int STALE = 4;

  localparam int SOURCE_TELEM = 0;
  localparam int SOURCE_EST = 1;
  localparam int SOURCE_NONE = 2;

  localparam int RUN_MAX = 255;
  localparam int QUIET_MAX = 65535;
  localparam int FILTER_LAG = 4;  // check result to smoothed output, in cycles
  localparam int TAPS = 12;
  localparam int TAP_COEF[TAPS] = '{6, 17, 49, 100, 152, 188, 188, 152, 100, 49, 17, 6};
  localparam int TAP_FRAC = 10;

  // Fields of one stream, as plain numbers
  typedef struct {
    int mask;
    int low;
    int high;
    int slew;
    int stale;
    int stuck;
    int bad_run;
    int good_run;
  } limits_t;

  function automatic int saturate(int value, int limit);
    return (value > limit) ? limit : value;
  endfunction

  // SMOOTHING
  class fir_ref;
    int history[TAPS];  // newest first

    function void reset();
      foreach (history[k]) history[k] = 0;
    endfunction

    // Direct form with round to nearest, ties to even. A restart fills the history with the
    // sample, as if it had been the input for ever.
    function int push(int sample, bit restart);
      longint sum;
      longint whole;
      longint fraction;
      for (int k = TAPS - 1; k > 0; k--) history[k] = restart ? sample : history[k-1];
      history[0] = sample;
      sum = 0;
      foreach (history[k]) sum += longint'(TAP_COEF[k]) * longint'(history[k]);
      whole = sum >>> TAP_FRAC;
      fraction = sum - (whole <<< TAP_FRAC);
      if (fraction > (1 << (TAP_FRAC - 1)) || (fraction == (1 << (TAP_FRAC - 1)) && whole[0]))
        whole++;
      return int'(whole);
    endfunction
  endclass

  // ONE STREAM
  class stream_ref;
    bit armed;
    bit expired;
    int quiet;
    bit last_valid;
    int last;
    int same;
    bit ref_valid;
    int reference;
    int bad;
    int good;
    bit healthy;
    bit restart;  // the last step used a sample that found the reference invalid

    function void reset();
      armed      = 0;
      expired    = 0;
      quiet      = 0;
      last_valid = 0;
      last       = 0;
      same       = 0;
      ref_valid  = 0;
      reference  = 0;
      bad        = 0;
      good       = 0;
      healthy    = 0;
    endfunction

    // One cycle of the check. The value is already signed or unsigned as the stream requires.
    function void step(input bit valid, input int value, input int status, input limits_t limits,
                       output bit used, output bit [NUM_REASONS-1:0] reasons);
      bit status_bad;
      bit range_bad;
      bit stuck_bad;
      used = 0;
      restart = 0;
      reasons = '0;

      if (!valid) begin
        if (armed && !expired) begin
          quiet = saturate(quiet + 1, QUIET_MAX);
          if (quiet >= limits.stale) begin
            expired        = 1;
            reasons[STALE] = 1;
            healthy        = 0;
            ref_valid      = 0;
            good           = 0;
          end
        end
        return;
      end

      armed      = 1;
      expired    = 0;
      quiet      = 0;
      status_bad = (status & limits.mask) != 0;
      range_bad  = value < limits.low || value > limits.high;
      stuck_bad  = 0;
      if (!status_bad && !range_bad) begin
        same       = (last_valid && value == last) ? saturate(same + 1, RUN_MAX) : 1;
        last       = value;
        last_valid = 1;
        stuck_bad  = same >= limits.stuck;
      end

      if (status_bad) reasons[STATUS] = 1;
      else if (range_bad) reasons[RANGE] = 1;
      else if (stuck_bad) reasons[STUCK] = 1;

      if (status_bad || range_bad || stuck_bad) begin
        bad  = saturate(bad + 1, RUN_MAX);
        good = 0;
        if (bad >= limits.bad_run) begin
          healthy   = 0;
          ref_valid = 0;
        end
      end else begin
        int kept;
        kept = value;
        if (ref_valid && value > reference + limits.slew) begin
          kept = reference + limits.slew;
          reasons[SLEW] = 1;
        end else if (ref_valid && value < reference - limits.slew) begin
          kept = reference - limits.slew;
          reasons[SLEW] = 1;
        end
        restart   = !ref_valid;
        reference = kept;
        ref_valid = 1;
        used      = 1;
        bad       = 0;
        good      = saturate(good + 1, RUN_MAX);
        if (good >= limits.good_run) healthy = 1;
      end
    endfunction
  endclass

  // PORT INPUTS OF ONE CYCLE
  typedef struct {
    bit pwr_valid;
    int pwr_sample;   // unsigned
    int pwr_status;
    bit temp_valid;
    int temp_dimm;
    int temp_sample;  // signed
    int temp_status;
    bit est_valid;
  } inputs_t;

  // EXPECTED OUTPUTS
  typedef struct {
    bit                   pwr_valid;
    int                   pwr_mw;
    int                   source;
    bit                   src_switch;
    bit                   fallback;
    bit [1:0]             temp_valid;
    int                   temp[2];
    int                   temp_raw[2];
    bit [1:0]             temp_lost;
    bit [NUM_REASONS-1:0] pt_reject;
    bit [NUM_REASONS-1:0] tt_reject;
  } outputs_t;

  // WHOLE UNIT
  // step() is called once per clock edge with that edge's inputs and gives the outputs after it.
  localparam int POWER_STREAM = 2;  // after the two DIMMs

  class telem_ref;
    stream_ref power;
    stream_ref dimm                                            [         2];
    fir_ref    fir                                             [         3];
    inputs_t   held;  // inputs registered at the last edge
    bit        est_seen;
    outputs_t  out;
    int        double_stale;  // both DIMMs expired at one edge
    // Smoothed results on their way to the outputs, by stream
    bit        lag_valid                                       [FILTER_LAG] [3];
    int        lag_value                                       [FILTER_LAG] [3];

    function new();
      double_stale = 0;
      power = new();
      dimm[0] = new();
      dimm[1] = new();
      foreach (fir[s]) fir[s] = new();
      reset();
    endfunction

    function void reset();
      power.reset();
      dimm[0].reset();
      dimm[1].reset();
      foreach (fir[s]) fir[s].reset();
      held          = '{default: 0};
      est_seen      = 0;
      out           = '{default: 0, temp: '{0, 0}, temp_raw: '{0, 0}};
      out.source    = SOURCE_NONE;
      out.temp_lost = 2'b11;
      foreach (lag_valid[k, s]) begin
        lag_valid[k][s] = 0;
        lag_value[k][s] = 0;
      end
    endfunction

    function void step(input bit rst_n, input inputs_t arriving, input limits_t pt,
                       input limits_t tt);
      bit used;
      bit [NUM_REASONS-1:0] reasons;
      int previous;
      int stale_count;

      if (!rst_n) begin
        reset();
        return;
      end

      // Smoothed outputs leave the lag line
      out.pwr_valid = lag_valid[FILTER_LAG-1][POWER_STREAM];
      if (out.pwr_valid) out.pwr_mw = lag_value[FILTER_LAG-1][POWER_STREAM];
      for (int d = 0; d < 2; d++) begin
        out.temp_valid[d] = lag_valid[FILTER_LAG-1][d];
        if (out.temp_valid[d]) out.temp[d] = lag_value[FILTER_LAG-1][d];
      end
      for (int k = FILTER_LAG - 1; k > 0; k--) begin
        lag_valid[k] = lag_valid[k-1];
        lag_value[k] = lag_value[k-1];
      end
      foreach (lag_valid[0][s]) lag_valid[0][s] = 0;

      // Power
      power.step(held.pwr_valid, held.pwr_sample, held.pwr_status, pt, used, reasons);
      out.pt_reject = reasons;
      if (used) begin
        lag_valid[0][POWER_STREAM] = 1;
        lag_value[0][POWER_STREAM] = fir[POWER_STREAM].push(power.reference, power.restart);
      end

      // Temperatures
      out.tt_reject = '0;
      stale_count   = 0;
      for (int d = 0; d < 2; d++) begin
        dimm[d].step(held.temp_valid && held.temp_dimm == d, held.temp_sample, held.temp_status, tt,
                     used, reasons);
        out.tt_reject |= reasons;
        stale_count += int'(reasons[STALE]);
        out.temp_lost[d] = !dimm[d].healthy;
        if (used) begin
          out.temp_raw[d] = dimm[d].reference;
          lag_valid[0][d] = 1;
          lag_value[0][d] = fir[d].push(dimm[d].reference, dimm[d].restart);
        end
      end

      if (stale_count == 2) double_stale++;

      // Source
      est_seen = est_seen || held.est_valid;
      previous = out.source;
      if (power.healthy) out.source = SOURCE_TELEM;
      else if (est_seen) out.source = SOURCE_EST;
      else out.source = SOURCE_NONE;
      out.src_switch = out.source != previous;
      out.fallback = previous == SOURCE_TELEM && out.source != SOURCE_TELEM;

      held = arriving;
    endfunction
  endclass

endpackage
