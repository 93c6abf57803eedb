// POWER OF ONE CHANNEL
// The power follows min(demand, limit) with a first-order lag of LAG_SHIFT. At the end of every
// period the mean becomes the measurement, bound when the demand was above the limit in any
// cycle of the period.
class tq_chan_power;
  localparam int LAG_SHIFT = 4;

  int     id;
  int     demand;
  int     ripple;       // square wave on the demand, in mW either side
  int     ripple_half;  // cycles per half wave
  int     period;
  int     count;
  int     total;
  int     level;  // power in 1/256 mW
  int     phase;
  bit     over;
  bit     forced;  // the measurement is set by the test

  int     meas;
  bit     meas_valid;
  bit     bound;

  // The channel starts settled at its demand, below the first limit
  function new(int id, int period, int demand, int limit);
    this.id = id;
    this.period = period;
    this.demand = demand;
    ripple = 0;
    ripple_half = 1;
    count = 0;
    total = 0;
    level = int'(min2(demand, limit)) <<< 8;
    phase = 0;
    over = 0;
    forced = 0;
    meas = 0;
    meas_valid = 0;
    bound = 0;
  endfunction

  function void force_meas(int mw, bit bound, bit valid = 1);
    forced = 1;
    meas = mw;
    meas_valid = valid;
    this.bound = bound;
  endfunction

  function void tick(int limit);
    int now = demand + (((phase / ripple_half) % 2 == 0) ? ripple : -ripple);
    int target = int'(min2(now, limit)) <<< 8;
    phase++;
    level += (target - level) >>> LAG_SHIFT;
    total += level >>> 8;
    if (now > limit) over = 1;
    count++;
    if (count < period) return;
    if (!forced) begin
      meas = int'(total / count);
      meas_valid = 1;
      bound = over;
    end
    count = 0;
    total = 0;
    over = 0;
  endfunction
endclass
