// LIMIT COMBINER (tq_cap_loop) AND EMERGENCY QUALIFICATION (tq_thermal)
// Limits are kept flat: the rank limits first (subchannel*NUM_RANKS+rank), then the subchannel
// limits, the channel limit, the read rates and the write rates.
//
// Inputs are kept per environment cycle and hold from that cycle on. A test can set the thermal
// steps or the qualified emergency level. With none set the steps follow SAFE_STEP (no temperature
// source) and the emergency level is qualified from the pin. The power cap sets no limit, so MODE
// bit 2 does not enter here.
class tq_limit_model;
  localparam int LIM_SUBCH = NUM_RANKS_TOTAL;
  localparam int LIM_CHAN = LIM_SUBCH + NUM_SUBCH;
  localparam int LIM_RD = LIM_CHAN + 1;
  localparam int LIM_WR = LIM_RD + NUM_SUBCH;
  localparam int NUM_LIMITS = LIM_WR + NUM_SUBCH;

  // inputs set by a test
  int step_at[NUM_DIMMS][longint];
  bit emer_at[longint];
  bit pin_at[longint];

  // units the top still holds idle
  bit combiner_idle;
  bit thermal_idle;

  // limits on limit_if in the current cycle, and the targets behind them
  int rank_limit[NUM_SUBCH][NUM_RANKS];
  int subch_limit[NUM_SUBCH];
  int chan_limit;
  int rd_rate[NUM_SUBCH], wr_rate[NUM_SUBCH];
  int lim[NUM_LIMITS];
  int target[NUM_LIMITS];

  // thermal and emergency state in the current cycle
  int step[NUM_DIMMS];
  bit emergency;
  bit sync[2];
  bit history[4];  // y(n) first
  longint high_cycles;

  function new();
    reset(null);
  endfunction

  function void reset(tq_active_cfg cfg);
    foreach (step[d]) step[d] = 0;
    emergency = 1'b0;
    sync = '{0, 0};
    history = '{0, 0, 0, 0};
    high_cycles = 0;
    for (int i = 0; i < NUM_LIMITS; i++) begin
      lim[i] = ceiling(i, 64);
      target[i] = lim[i];
    end
    if (cfg != null) publish(cfg);
  endfunction

  // INPUTS
  function void set_step(longint cycle, int dimm, int value);
    step_at[dimm][cycle] = value;
  endfunction

  function void set_emergency(longint cycle, bit level);
    emer_at[cycle] = level;
  endfunction

  function void pin(longint cycle, bit level);
    pin_at[cycle] = level;
  endfunction

  static function bit latest_bit(ref bit at[longint], input longint cycle, output bit value);
    longint k = cycle;
    if (at.size() == 0) return 0;
    if (!at.exists(k) && at.prev(k) == 0) return 0;
    value = at[k];
    return 1;
  endfunction

  static function bit latest_int(ref int at[longint], input longint cycle, output int value);
    longint k = cycle;
    if (at.size() == 0) return 0;
    if (!at.exists(k) && at.prev(k) == 0) return 0;
    value = at[k];
    return 1;
  endfunction

  // HELPERS
  static function int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  static function int ceiling(int i, int bucket_len);
    int w = 16 * bucket_len;
    if (i < LIM_SUBCH) return w;
    if (i < LIM_CHAN) return 2 * w;
    if (i == LIM_CHAN) return 4 * w;
    return 512;
  endfunction

  // The specification gives the factors 4 and 8 as figures, not as rank counts, so they stay at
  // every size, like the ceilings.
  static function int emer_value(int i, tq_active_cfg cfg);
    if (i < LIM_SUBCH) return cfg.emer_act;
    if (i < LIM_CHAN) return 4 * cfg.emer_act;
    if (i == LIM_CHAN) return 8 * cfg.emer_act;
    if (i < LIM_WR) return cfg.emer_rd_rate;
    return cfg.emer_wr_rate;
  endfunction

  // limit_if of the current cycle; an idle combiner passes the active registers through
  function void publish(tq_active_cfg cfg);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++)
        rank_limit[s][r] = combiner_idle ? cfg.rank_limit[s][r] : lim[NUM_RANKS*s+r];
      subch_limit[s] = combiner_idle ? cfg.subch_limit[s] : lim[LIM_SUBCH+s];
      rd_rate[s] = combiner_idle ? cfg.rd_rate[s] : lim[LIM_RD+s];
      wr_rate[s] = combiner_idle ? cfg.wr_rate[s] : lim[LIM_WR+s];
    end
    chan_limit = combiner_idle ? cfg.chan_limit : lim[LIM_CHAN];
  endfunction

  // Enabled sources of limit i in the current cycle
  function int source(int i, tq_active_cfg cfg);
    int v = ceiling(i, cfg.bucket_len);
    if (cfg.mode[MODE_BUDGET]) begin
      if (i < LIM_SUBCH) v = min2(v, cfg.rank_limit[i/NUM_RANKS][i%NUM_RANKS]);
      else if (i < LIM_CHAN) v = min2(v, cfg.subch_limit[i-LIM_SUBCH]);
      else if (i == LIM_CHAN) v = min2(v, cfg.chan_limit);
    end
    if (cfg.mode[MODE_BWCAP]) begin
      if (i >= LIM_RD && i < LIM_WR) v = min2(v, cfg.rd_rate[i-LIM_RD]);
      else if (i >= LIM_WR) v = min2(v, cfg.wr_rate[i-LIM_WR]);
    end
    if (cfg.mode[MODE_THERMAL]) begin
      if (i < LIM_SUBCH) begin
        int k = min2(step[(i % NUM_RANKS) / RANKS_PER_DIMM], THERM_STEPS);
        if (k >= 1) v = min2(v, cfg.therm_act[k-1]);
      end else if (i >= LIM_RD) begin
        for (int d = 0; d < NUM_DIMMS; d++) begin
          int k = min2(step[d], THERM_STEPS);
          if (k >= 1) v = min2(v, i < LIM_WR ? cfg.therm_rd[k-1] : cfg.therm_wr[k-1]);
        end
      end
    end
    return v;
  endfunction

  // END OF CYCLE n (environment cycle), with the configuration, bucket end and cycle number of n
  function void end_cycle(longint cycle, tq_active_cfg cfg, bit bucket_end);
    int next_target[NUM_LIMITS];
    int step_act = cfg.ramp_act, step_rate = cfg.ramp_rate;

    // targets from the sources of this cycle
    for (int i = 0; i < NUM_LIMITS; i++) next_target[i] = source(i, cfg);

    // ramp up only at a bucket end, clamp to the ceiling and under emergency
    for (int i = 0; i < NUM_LIMITS; i++) begin
      int v;
      if (target[i] <= lim[i]) v = target[i];
      else if (bucket_end) v = min2(target[i], lim[i] + (i < LIM_RD ? step_act : step_rate));
      else v = lim[i];
      v = min2(v, ceiling(i, cfg.bucket_len));
      if (emergency) v = min2(v, emer_value(i, cfg));
      lim[i] = v;
    end

    target = next_target;
    emergency_and_steps(cycle, cfg);
  endfunction

  // Qualified emergency level and thermal steps of the next cycle
  function void emergency_and_steps(longint cycle, tq_active_cfg cfg);
    bit y, p, level;
    int f = cfg.emer_filter + 1;
    bit all_one = 1'b1, all_zero = 1'b1;

    // y(n) = p(n-2), zero in cycles 1 and 2
    high_cycles++;
    y = high_cycles > 2 ? sync[1] : 1'b0;
    p = pin_at.exists(cycle) ? pin_at[cycle] : 1'b0;
    sync[1] = sync[0];
    sync[0] = p;
    for (int k = 3; k > 0; k--) history[k] = history[k-1];
    history[0] = y;
    for (int k = 0; k < f; k++) begin
      all_one &= history[k];
      all_zero &= !history[k];
    end
    if (thermal_idle) emergency = 1'b0;
    else if (latest_bit(emer_at, cycle + 1, level)) emergency = level;
    else if (all_one) emergency = 1'b1;
    else if (all_zero) emergency = 1'b0;

    // SAFE_STEP while the temperature source is lost, unless a test sets the step
    for (int d = 0; d < NUM_DIMMS; d++) begin
      int v;
      if (thermal_idle) step[d] = 0;
      else if (latest_int(step_at[d], cycle + 1, v)) step[d] = v;
      else step[d] = min2(cfg.safe_step, THERM_STEPS);
    end
  endfunction
endclass
