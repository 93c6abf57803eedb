package tb_cap_loop_pkg;
  import tq_pkg::*;

  localparam int NUM_LIMITS = 15;
  localparam int SUBCH_BASE = 8;
  localparam int CHAN_INDEX = 10;
  localparam int RD_BASE = 11;
  localparam int WR_BASE = 13;
  localparam longint FULL = 64'hFFFF000;
  localparam longint SUM_MAX = (64'd1 << 36) - 1;
  localparam longint HELD_MAX = (64'd1 << 24) - 1;
  localparam longint REFILL_MAX = (64'd1 << 22) - 1;

  function automatic longint min2(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic longint clip(longint x, longint lo, longint hi);
    if (x < lo) return lo;
    if (x > hi) return hi;
    return x;
  endfunction

  function automatic real clip_real(real x, real lo, real hi);
    if (x < lo) return lo;
    if (x > hi) return hi;
    return x;
  endfunction

  // Refill per cycle in 1/16 pJ of a budget in 2^-12 mW
  function automatic longint refill_of(longint budget);
    return min2(REFILL_MAX, (budget * 25) >> 11);
  endfunction

  function automatic longint peak_of(cfg_t cfg);
    return min2(refill_of(longint'(tq_cap_pkg::BUDGET_FULL)),
                64 * max2(longint'(cfg.ew_act), max2(longint'(cfg.ew_rd), longint'(cfg.ew_wr))));
  endfunction

  // Reference model of tq_cap_loop, written from its specification section
  class loop_ref;
    // COMBINER STATE
    longint target[NUM_LIMITS];
    longint limit[NUM_LIMITS];

    // APPLIED BUDGET, REFILL AND IN FORCE
    longint applied;  // A, 2^-12 mW
    real applied_real;  // A in mW, kept in floating point
    bit power_on_last;
    longint converted;  // AC
    longint refill;
    bit in_force;

    // MULTIPLIER PIPELINE, INDEX 1 ANSWERS THIS CYCLE
    bit pipe_valid[2];
    longint pipe_a[2];
    longint pipe_b[2];
    int pipe_kind[2];  // 0 KP, 1 KI, 2 refill, 3 mean low, 4 mean high

    // PERIOD MEAN STATE
    longint mean_sum;
    bit mean_whole;  // W
    longint mean_total;
    longint mean_recip;
    int     mean_age;  // cycles since the last whole period ended in the next clock, -1 before the first
    bit mean_live;
    longint mean_low;
    longint mean_quotient;
    longint mean_mw;  // MP
    bit mean_usable;  // V

    // WITHHOLD COUNTS
    longint credit_sum;  // CH
    longint credit_total;  // WC

    // CONTROLLER STATE
    int phase;
    bit pending;
    pwr_src_e step_source;
    longint measured;
    longint setpoint;  // the register SP
    longint setpoint_next;  // SP1
    longint offset;  // O, the estimator offset: MP - est_mw of the last step on the mean
    bit step_rejoin;  // the step started while the setpoint tracked a rejoin
    bit step_on_mean;  // the step's M is MP
    longint offset_before;  // O before the step on the mean set it
    bit freeze;
    bit fresh;  // an estimator pulse that no step on a source has taken
    bit step_fresh;  // the step's period not yet integrated
    bit error_neg;
    longint error_mag;
    longint prop;
    longint integ;
    longint out;
    longint prop_last;
    real prop_real, integ_real, out_real, prop_last_real;
    bit safe, finished, update;

    // MEASUREMENT FOR THE POOL AND ITS LIMIT
    bit rejoin_last;
    longint pwr_limit_last;  // PWR_LIMIT of the previous cycle
    pwr_src_e src_last;  // pwr_src of the previous cycle
    bit fallback_open;  // the source left SRC_TELEM and has not come back
    int fallback_ends;  // period ends since that fallback
    bit bound;  // WC != 0 at the step start
    longint meas_mw;
    bit meas_valid;
    bit meas_bound;

    // EVENTS SEEN, FOR THE SUMMARY
    int unsigned conv_waits;  // refill conversion held back by the controller
    int unsigned ramp_rises;  // applied budget rose by a ramp step short of the request
    int unsigned entries;  // MODE bit 2 set
    int unsigned clipped_entries;  // entry budget clipped to BUDGET_MIN or BUDGET_MAX
    int unsigned forced_entries;  // entry while the credit was still in force
    int unsigned held_exits;  // cycles in force with MODE bit 2 clear
    int unsigned frozen_rises;  // rising integral term dropped by the freeze
    int unsigned frozen_falls;  // falling integral term kept under the freeze
    int unsigned free_rises;  // rising integral term kept
    int unsigned lone_leave_outs;  // step after a period with one leave-out of the credit alone
    int unsigned dropped_steps;  // step in progress dropped by a source switch
    int unsigned repeat_terms;  // integral term dropped, the period already stepped on
    int unsigned deferred_steps;  // step started from a pending estimator pulse
    int unsigned mean_steps;  // telemetry step on the period mean
    int unsigned fallback_steps;  // telemetry step on the estimate, the mean being unusable
    int unsigned voided_means;  // whole period voided by a switch during its conversion
    int unsigned clamped_means;  // quotient above 0xFFFF
    int unsigned output_clips;  // controller output clipped
    int unsigned pool_drops;  // setpoint above the pool's limit taken down at once
    int unsigned pool_ramps;  // setpoint above the limit ramped down, the pool not in use
    int unsigned rejoin_tracks;  // cycles the setpoint followed the limit in a rejoin
    int unsigned measurements;  // steps that gave the pool a measurement
    int unsigned limit_entries;  // entry whose commit also changed PWR_LIMIT
    int unsigned entry_steps;  // step started in an entry cycle
    int unsigned entry_limit_steps;  // of those, with PWR_LIMIT not the register SP
    int unsigned rejoin_steps;  // step started while the setpoint tracked a rejoin
    int unsigned rejoin_late_steps;  // of those, finished after the tracking ended
    int unsigned rejoin_moved_steps;  // of those, writing a limit that is not their SP1
    int unsigned offset_steps;  // step on the estimate with a non-zero offset
    int unsigned offset_clips;  // estimate and offset clipped to 0 or 65535
    int unsigned mean_offsets;  // step on the mean that set a non-zero offset
    int unsigned quick_returns;  // return to SRC_TELEM within a period of the fallback, O not 0
    int unsigned dropped_mean_steps;  // step on the mean that a switch dropped, having changed O

    function new();
      longint w;
      w = 64 * 16;
      for (int i = 0; i < NUM_LIMITS; i++) begin
        limit[i]  = reset_ceiling(i, w);
        target[i] = limit[i];
      end
      applied = FULL;
      applied_real = real'(FULL) / 4096.0;
      power_on_last = 0;
      converted = FULL;
      refill = refill_of(FULL);
      in_force = 0;
      for (int k = 0; k < 2; k++) pipe_valid[k] = 0;
      mean_sum = 0;
      mean_whole = 0;
      mean_age = -1;
      mean_live = 0;
      mean_mw = 0;
      mean_usable = 0;
      credit_sum = 0;
      credit_total = 0;
      phase = 0;
      pending = 0;
      fresh = 1;
      step_fresh = 0;
      step_source = SRC_NONE;
      setpoint = 20000;
      offset = 0;
      step_rejoin = 0;
      step_on_mean = 0;
      offset_before = 0;
      out = FULL;
      out_real = real'(FULL) / 4096.0;
      prop_last = 0;
      prop_last_real = 0.0;
      safe = 0;
      finished = 0;
      update = 0;
      rejoin_last = 0;
      pwr_limit_last = 20000;
      src_last = SRC_NONE;
      fallback_open = 0;
      fallback_ends = 0;
      meas_mw = 0;
      meas_valid = 0;
      meas_bound = 0;
    endfunction

    static function longint reset_ceiling(int i, longint w);
      if (i < SUBCH_BASE) return w;
      if (i < CHAN_INDEX) return 2 * w;
      if (i == CHAN_INDEX) return 4 * w;
      return 512;
    endfunction

    function longint ceiling_of(int i, cfg_t cfg);
      longint w;
      w = longint'(cfg.bucket_len) * 16;
      return reset_ceiling(i, w);
    endfunction

    function longint emer_of(int i, cfg_t cfg);
      if (i < SUBCH_BASE) return longint'(cfg.emer_act_limit);
      if (i < CHAN_INDEX) return 4 * longint'(cfg.emer_act_limit);
      if (i == CHAN_INDEX) return 8 * longint'(cfg.emer_act_limit);
      if (i < WR_BASE) return longint'(cfg.emer_rd_rate);
      return longint'(cfg.emer_wr_rate);
    endfunction

    function longint step_of(int i, cfg_t cfg);
      return (i < RD_BASE) ? longint'(cfg.ramp_act) : longint'(cfg.ramp_rate);
    endfunction

    // One clock edge: the inputs are the values of the cycle that ends
    function void clock(cfg_t cfg, bit bucket_end, bit emergency, logic [1:0][2:0] therm_step,
                        bit period_end, pwr_src_e src, longint pwr_raw, bit src_switch,
                        bit est_valid, longint est_mw, longint est_cmd_mw, longint credit_held,
                        longint pool_limit, bit pool_in_use,
                        bit pool_rejoin);
      bit power_on, no_source, entry, start, finish, pi_issue, mean_issue, conv_issue;
      bit in_force_next, tracking;
      longint request, applied_next, product, budget_min, budget_max, entry_budget, raised;
      real request_real, applied_next_real, product_real;
      longint t_next[NUM_LIMITS], l_next[NUM_LIMITS];
      longint therm_act[2], therm_rd, therm_wr;
      bit therm_on  [2];
      int phase_now;

      phase_now = phase;
      power_on = cfg.mode[MODE_PWRCAP];
      no_source = src == SRC_NONE;
      entry = power_on && !power_on_last;
      // The setpoint tracks a rejoin while the pool rejoins and in the cycle it leaves rejoin
      tracking = pool_rejoin || rejoin_last;
      start = power_on && (src_switch || ((est_valid || pending) && phase == 0));
      finish = power_on && phase == 6 && !start;
      budget_min = longint'(cfg.budget_min) * 4096;
      budget_max = longint'(cfg.budget_max) * 4096;
      if (!power_on) begin
        request = FULL;
        request_real = real'(FULL) / 4096.0;
      end else if (no_source) begin
        request = longint'(cfg.safe_budget) * 4096;
        request_real = real'(cfg.safe_budget);
      end else begin
        request = out;
        request_real = out_real;
      end
      pi_issue = (phase == 2 || phase == 3) && step_source != SRC_NONE && power_on && !src_switch;
      mean_issue = mean_age == 1 || mean_age == 2;

      // APPLIED BUDGET
      entry_budget = clip(est_cmd_mw, longint'(cfg.budget_min), longint'(cfg.budget_max)) * 4096;
      raised = applied + longint'(cfg.budget_step) * 4096;
      if (entry) applied_next = min2(applied, entry_budget);
      else if (request <= applied) applied_next = request;
      else if (bucket_end) applied_next = min2(request, raised);
      else applied_next = applied;
      if (entry)
        applied_next_real = (real'(entry_budget) / 4096.0 < applied_real) ?
          real'(entry_budget) / 4096.0 : applied_real;
      else if (request_real <= applied_real) applied_next_real = request_real;
      else if (bucket_end)
        applied_next_real = (applied_real + real'(cfg.budget_step) < request_real) ?
            applied_real + real'(cfg.budget_step) : request_real;
      else applied_next_real = applied_real;

      if (entry) begin
        entries++;
        if (est_cmd_mw < longint'(cfg.budget_min) || est_cmd_mw > longint'(cfg.budget_max))
          clipped_entries++;
        if (in_force) forced_entries++;
        if (longint'(cfg.pwr_limit) != pwr_limit_last && !tracking) limit_entries++;
      end
      if (!entry && request > applied && bucket_end && raised < request) ramp_rises++;
      if (!power_on && in_force) held_exits++;

      // REFILL ISSUE AND IN FORCE
      conv_issue = applied != converted && !pi_issue && !mean_issue;
      if (applied != converted && (pi_issue || mean_issue)) conv_waits++;
      in_force_next = power_on || (in_force && refill < peak_of(cfg));

      if (start && phase != 0) dropped_steps++;
      // The offset is that of the last step on the mean even when a switch drops the step
      if (start && phase != 0 && step_on_mean && offset != offset_before) dropped_mean_steps++;
      if (start && pending && !src_switch && !est_valid) deferred_steps++;

      // TARGETS
      for (int d = 0; d < 2; d++) begin
        int k;
        k = therm_step[d] > 4 ? 4 : int'(therm_step[d]);
        therm_on[d] = cfg.mode[MODE_THERMAL] && k != 0;
        therm_act[d] = therm_on[d] ? longint'(cfg.therm_act_limit[k-1]) : 1 << 30;
      end
      therm_rd = 1 << 30;
      therm_wr = 1 << 30;
      for (int d = 0; d < 2; d++) begin
        int k;
        k = therm_step[d] > 4 ? 4 : int'(therm_step[d]);
        if (therm_on[d]) begin
          therm_rd = min2(therm_rd, longint'(cfg.therm_rd_rate[k-1]));
          therm_wr = min2(therm_wr, longint'(cfg.therm_wr_rate[k-1]));
        end
      end
      for (int i = 0; i < NUM_LIMITS; i++) t_next[i] = ceiling_of(i, cfg);
      for (int s = 0; s < 2; s++) begin
        for (int r = 0; r < 4; r++) begin
          int i;
          i = s * 4 + r;
          if (cfg.mode[MODE_BUDGET])
            t_next[i] = min2(t_next[i], longint'(cfg.rank_act_limit[s][r]));
          t_next[i] = min2(t_next[i], therm_act[r/2]);
        end
        if (cfg.mode[MODE_BUDGET])
          t_next[SUBCH_BASE+s] = min2(t_next[SUBCH_BASE+s], longint'(cfg.subch_act_limit[s]));
        if (cfg.mode[MODE_BWCAP]) begin
          t_next[RD_BASE+s] = min2(t_next[RD_BASE+s], longint'(cfg.rd_rate[s]));
          t_next[WR_BASE+s] = min2(t_next[WR_BASE+s], longint'(cfg.wr_rate[s]));
        end
        t_next[RD_BASE+s] = min2(t_next[RD_BASE+s], therm_rd);
        t_next[WR_BASE+s] = min2(t_next[WR_BASE+s], therm_wr);
      end
      if (cfg.mode[MODE_BUDGET])
        t_next[CHAN_INDEX] = min2(t_next[CHAN_INDEX], longint'(cfg.chan_act_limit));

      // RAMPED LIMITS
      for (int i = 0; i < NUM_LIMITS; i++) begin
        longint n;
        if (target[i] <= limit[i]) n = target[i];
        else if (bucket_end) n = min2(target[i], limit[i] + step_of(i, cfg));
        else n = limit[i];
        n = min2(n, ceiling_of(i, cfg));
        if (emergency) n = min2(n, emer_of(i, cfg));
        l_next[i] = n;
      end

      // MULTIPLIER ANSWER
      product = pipe_a[1] * pipe_b[1];
      product_real = real'(product);
      if (pipe_valid[1] && pipe_kind[1] == 2) refill = min2(REFILL_MAX, product >> 11);

      // PERIOD MEAN
      // The quotient of cycle m+4 and the mean of m+5 use the products of the two passes.
      if (pipe_valid[1] && pipe_kind[1] == 3) mean_low = product >> 16;
      if (pipe_valid[1] && pipe_kind[1] == 4) mean_quotient = (product + mean_low) >> 16;
      if (start && src == SRC_TELEM && !src_switch) begin
        if (mean_usable) mean_steps++;
        else fallback_steps++;
      end
      if (mean_age == 5) begin
        if (!mean_live) voided_means++;
        if (mean_quotient > 'hFFFF) clamped_means++;
      end

      // CONTROLLER
      if (phase == 1) begin
        longint e;
        e = setpoint_next - measured;
        error_neg = e < 0;
        error_mag = e < 0 ? -e : e;
      end
      if (phase == 4) begin
        prop = error_neg ? -product : product;
        prop_real = (error_neg ? -product_real : product_real) / 4096.0;
      end
      if (phase == 5) begin
        longint k;
        real k_real;
        k = error_neg ? -product : product;
        k_real = (error_neg ? -product_real : product_real) / 4096.0;
        if (!step_fresh) begin
          if (k != 0) repeat_terms++;
          k = 0;
          k_real = 0.0;
        end else if (freeze && k > 0) begin
          k = 0;
          k_real = 0.0;
          frozen_rises++;
        end else if (freeze && k < 0) begin
          frozen_falls++;
        end else if (k > 0) begin
          free_rises++;
        end
        integ = applied - prop_last + k;
        integ_real = applied_real - prop_last_real + k_real;
      end
      if (!power_on || no_source || entry) begin
        out = applied_next;
        out_real = applied_next_real;
        prop_last = 0;
        prop_last_real = 0.0;
      end else if (finish && step_source != SRC_NONE) begin
        out = clip(integ + prop, budget_min, budget_max);
        out_real = clip_real(integ_real + prop_real, real'(cfg.budget_min), real'(cfg.budget_max));
        if (out != integ + prop) output_clips++;
        prop_last = prop;
        prop_last_real = prop_real;
      end
      if (finish && step_rejoin && !tracking) begin
        rejoin_late_steps++;
        if (pool_limit != setpoint_next) rejoin_moved_steps++;
      end
      // The pool takes the measurement of every step on a source, in its last cycle
      if (finish && step_source != SRC_NONE) begin
        meas_mw = measured;
        meas_bound = bound;
        measurements++;
      end
      if (!power_on) meas_valid = 0;
      else if (finish && step_source != SRC_NONE) meas_valid = 1;
      if (!power_on) begin
        fresh = 1;
        step_fresh = 0;
      end else if (start) begin
        bit f;
        f = est_valid || fresh || (phase != 0 && step_fresh);
        fresh = no_source && f;
        step_fresh = f;
      end else begin
        fresh = fresh || est_valid;
      end
      // Fallbacks and returns to telemetry, for the summary
      if (src_switch && src_last == SRC_TELEM && src != SRC_TELEM) begin
        fallback_open = 1;
        fallback_ends = 0;
      end else if (src_switch && src == SRC_TELEM) begin
        if (power_on && fallback_open && fallback_ends <= 1 && offset != 0) quick_returns++;
        fallback_open = 0;
      end
      if (period_end) fallback_ends++;
      src_last = src;
      if (start) begin
        longint sp, sp_cycle, goal, step;
        bit on_mean;
        goal = pool_limit;
        step = longint'(cfg.setpoint_step);
        step_source = src;
        // M is the mean on a usable period of telemetry, otherwise the estimate and its offset
        on_mean = src == SRC_TELEM && mean_usable && !src_switch;
        measured = on_mean ? mean_mw : clip(est_mw + offset, 0, 65535);
        if (!on_mean && offset != 0) offset_steps++;
        if (!on_mean && measured != est_mw + offset) offset_clips++;
        if (on_mean && mean_mw != est_mw) mean_offsets++;
        offset_before = offset;
        if (on_mean) offset = mean_mw - est_mw;
        step_on_mean = on_mean;
        freeze = credit_total == 0;
        bound = credit_total != 0;
        if (credit_total == 1) lone_leave_outs++;
        // SP of the cycle: the limit while tracking a rejoin, PWR_LIMIT in an entry cycle
        if (tracking) sp_cycle = pool_limit;
        else if (entry) sp_cycle = longint'(cfg.pwr_limit);
        else sp_cycle = setpoint;
        sp = sp_cycle;
        if (sp < goal) sp = min2(goal, sp + step);
        else if (sp > goal && pool_in_use) sp = goal;
        else if (sp > goal) sp = max2(goal, sp - step);
        if (sp_cycle > goal && sp_cycle - goal > step) begin
          if (pool_in_use) pool_drops++;
          else pool_ramps++;
        end
        setpoint_next = sp;
        step_rejoin = tracking;
        if (tracking) rejoin_steps++;
        if (entry) begin
          entry_steps++;
          if (setpoint != longint'(cfg.pwr_limit)) entry_limit_steps++;
        end
      end
      // In a rejoin and in the cycle after it the setpoint follows the pool's limit. While MODE
      // bit 2 is clear and in an entry cycle it takes PWR_LIMIT. A step that started while it
      // tracked a rejoin writes the limit of its last cycle.
      if (tracking) begin
        setpoint = pool_limit;
        rejoin_tracks++;
      end else if (!power_on || entry) begin
        setpoint = longint'(cfg.pwr_limit);
      end else if (finish) begin
        setpoint = step_rejoin ? pool_limit : setpoint_next;
      end
      rejoin_last = pool_rejoin;
      pwr_limit_last = longint'(cfg.pwr_limit);
      // The offset is 0 in every cycle after one with MODE bit 2 clear
      if (!power_on) offset = 0;

      update = power_on && finished;
      finished = finish;
      safe = power_on && no_source;
      pending = power_on && !start && (pending || est_valid);
      if (!power_on) phase = 0;
      else if (start) phase = 1;
      else if (phase == 6) phase = 0;
      else if (phase != 0) phase++;

      // MULTIPLIER ISSUE
      pipe_valid[1] = pipe_valid[0];
      pipe_a[1] = pipe_a[0];
      pipe_b[1] = pipe_b[0];
      pipe_kind[1] = pipe_kind[0];
      pipe_valid[0] = pi_issue || mean_issue || conv_issue;
      if (pi_issue && mean_issue) $error("gain and mean passes in one cycle");
      if (pi_issue) begin
        pipe_kind[0] = (phase_now == 2) ? 0 : 1;
        pipe_a[0] = (phase_now == 2) ? longint'(cfg.kp) : longint'(cfg.ki);
        pipe_b[0] = error_mag;
      end else if (mean_issue) begin
        pipe_kind[0] = (mean_age == 1) ? 3 : 4;
        pipe_a[0] = (mean_age == 1) ? (mean_recip & 'hFFFF) : (mean_recip >> 16);
        pipe_b[0] = mean_total;
      end else if (conv_issue) begin
        pipe_kind[0] = 2;
        pipe_a[0] = 25;
        pipe_b[0] = applied;
        converted = applied;
      end

      // MEAN REGISTERS
      if (mean_age == 5) mean_mw = min2(mean_quotient, 'hFFFF);
      if (src_switch || period_end) mean_usable = 0;
      else if (mean_age == 5) mean_usable = mean_live;
      if (mean_age >= 0 && mean_age < 6) mean_age++;
      if (src_switch) mean_live = 0;
      if (period_end) begin
        bit whole;
        whole = mean_whole && !src_switch;
        mean_total = min2(mean_sum + pwr_raw, SUM_MAX);
        mean_recip = longint'(cfg.est_recip);
        mean_sum = 0;
        mean_live = whole;
        if (whole) mean_age = 1;
        mean_whole = 1;
      end else begin
        mean_sum = min2(mean_sum + pwr_raw, SUM_MAX);
        if (src_switch) mean_whole = 0;
      end

      // WITHHOLD COUNTS
      if (period_end) begin
        credit_total = min2(HELD_MAX, credit_sum + credit_held);
        credit_sum = 0;
      end else begin
        credit_sum = min2(HELD_MAX, credit_sum + credit_held);
      end

      // REGISTER UPDATES
      applied = applied_next;
      applied_real = applied_next_real;
      power_on_last = power_on;
      in_force = in_force_next;
      for (int i = 0; i < NUM_LIMITS; i++) begin
        target[i] = t_next[i];
        limit[i]  = l_next[i];
      end
    endfunction
  endclass

endpackage
