package tq_tenant_directed_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;
  import tq_pwr_env_pkg::*;
  import tq_pwr_test_pkg::*;

  // ONE GATE DECISION
  // Outcomes with and without the throttles, taken from the reference model before it decides the
  // same offer, the responses seen at the ports, and the window sums counted at the PHY lanes
  class tq_tenant_decision;
    longint cycle;
    longint bucket;
    int offer_n;
    int sum[NUM_TENANTS];  // S_u of the cycle before, so the sums the permits in force came from
    int chan_sum;
    tq_offer offer;
    outcome_e res[NUM_SUBCH][NUM_CAND];
    bit free[NUM_SUBCH][NUM_CAND];  // passes with every throttle removed
    int cause[NUM_SUBCH][NUM_CAND];
    bit share[NUM_SUBCH][NUM_CAND];
    int tenant[NUM_SUBCH][NUM_CAND];
    bit act[NUM_SUBCH][NUM_CAND];
    bit accepted[NUM_SUBCH][NUM_CAND];
    int limit[NUM_TENANTS];  // ramped tenant limits of the model, those of the next permits
    int chan_head;  // channel headroom behind the permits in force
    int priority_subch;
    bit reserve[NUM_SUBCH];

    // Activates of subchannel s and tenant u (every tenant for u < 0)
    function bit mine(int s, int j, int u);
      return act[s][j] && (u < 0 || tenant[s][j] == u);
    endfunction

    function int offered(int s, int u = -1);
      int n = 0;
      for (int j = 0; j < NUM_CAND; j++) n += mine(s, j, u);
      return n;
    endfunction

    function int free_acts(int s, int u = -1);
      int n = 0;
      for (int j = 0; j < NUM_CAND; j++) n += mine(s, j, u) && free[s][j];
      return n;
    endfunction

    function int passed(int s, int u = -1);
      int n = 0;
      for (int j = 0; j < NUM_CAND; j++) n += mine(s, j, u) && accepted[s][j];
      return n;
    endfunction

    // Passes that no throttle could have stopped: minimum share or forced
    function int beyond(int s, int u = -1);
      int n = 0;
      for (int j = 0; j < NUM_CAND; j++)
        n += mine(s, j, u) && accepted[s][j] && (share[s][j] || res[s][j] == OUT_PASS_FORCED);
      return n;
    endfunction

    function int forced(int s, int u = -1);
      int n = 0;
      for (int j = 0; j < NUM_CAND; j++) n += mine(s, j, u) && accepted[s][j] && res[s][j] == OUT_PASS_FORCED;
      return n;
    endfunction
  endclass

  // DECISIONS AT THE PORTS
  // Runs beside the command environment like the statistics monitor: the outcomes are formed at
  // the rising edge before the model's own step and kept when that step decided the same offer.
  // Activates are counted by bucket from the responses, so the window sums follow the ports.
  class tq_tenant_watch;
    tq_cmd_env env;
    virtual tq_cmd_if vif;
    virtual tq_apb_if avif;
    tq_tenant_decision log[$];
    tq_tenant_decision next;
    int acts[NUM_TENANTS][longint];
    int extra[NUM_TENANTS][longint];  // minimum-share and forced passes among them
    int chan[longint];
    bit keep = 1'b1;

    // first cycles of the APB accesses
    bit access_open;
    longint access_first, last_first;

    function new(tq_cmd_env env, virtual tq_cmd_if vif, virtual tq_apb_if avif);
      this.env = env;
      this.vif = vif;
      this.avif = avif;
    endfunction

    task run();
      fork
        forever begin
          @(posedge vif.clk);
          predict();
        end
        forever begin
          @(env.tick);
          observe();
        end
      join_none
    endtask

    static function int at(ref int counts[longint], input longint key);
      return counts.exists(key) ? counts[key] : 0;
    endfunction

    // Activates of tenant u (the channel for u < 0) in the window that ends with bucket k, with
    // the minimum-share and forced passes left out when plain is set
    function int window(int u, longint k, bit plain = 0);
      int n = 0;
      for (longint b = k - NUM_BUCKETS + 1; b <= k; b++) begin
        if (u < 0) n += at(chan, b);
        else n += at(acts[u], b) - (plain ? at(extra[u], b) : 0);
      end
      return n;
    endfunction

    function int bucket_acts(int u, longint k);
      return at(acts[u], k);
    endfunction

    function void predict();
      longint c = env.cycle;
      int saved;
      tq_offer o;
      tq_tenant_decision r;
      next = null;
      if (!env.model.offers.exists(c - LATENCY) || env.low.exists(c - 1)) return;
      o = env.model.offers[c - LATENCY];
      if (!o.rst_n) return;
      r = new();
      r.cycle = c - 1;
      r.bucket = env.model.tb.bucket;
      r.offer = o;
      foreach (r.sum[u]) r.sum[u] = window(u, r.bucket);
      r.chan_sum = window(-1, r.bucket);
      foreach (r.limit[u]) r.limit[u] = env.model.tenant.limit[u];
      r.chan_head = env.model.budget.head;
      r.priority_subch = env.model.budget.first_sub;
      r.reserve = env.model.budget.reserve;
      saved = env.model.offer_n;
      env.model.fill_permits();
      env.model.offer_n = saved + 1;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        outcome_e res[NUM_CAND], free[NUM_CAND];
        bit renewed[NUM_CAND];
        env.model.decide(s, o, 1'b1, res, renewed);
        for (int j = 0; j < NUM_CAND; j++) begin
          r.res[s][j] = res[j];
          r.cause[s][j] = env.model.cause_of[j];
          r.share[s][j] = env.model.share_of[j];
          r.tenant[s][j] = o.valid[s][j] ? env.model.candidate_tenant(o, s, j) : 0;
          r.act[s][j] = o.valid[s][j] && tq_decode(o.ca0[s][j]) == CLS_ACT;
        end
        env.model.decide(s, o, 1'b0, free, renewed);
        for (int j = 0; j < NUM_CAND; j++) r.free[s][j] = free[j] inside {OUT_PASS, OUT_PASS_FORCED};
      end
      env.model.offer_n = saved;
      r.offer_n = saved + 1;
      next = r;
    endfunction

    function void observe();
      tq_tenant_decision r = next;
      next = null;
      if (avif.psel === 1'b1 && avif.penable === 1'b1 && !access_open) begin
        access_open = 1'b1;
        access_first = env.cycle - 1;
      end
      if (access_open && avif.pready === 1'b1) begin
        access_open = 1'b0;
        last_first = access_first;
      end
      if (r == null || r.cycle != env.cycle - 2 || env.model.offer_n != r.offer_n) return;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int j = 0; j < NUM_CAND; j++) begin
          int u = r.tenant[s][j];
          r.accepted[s][j] = vif.sched_accept[s][j] === 1'b1;
          if (!r.act[s][j] || !r.accepted[s][j]) continue;
          acts[u][r.bucket] = at(acts[u], r.bucket) + 1;
          chan[r.bucket] = at(chan, r.bucket) + 1;
          if (r.share[s][j] || r.res[s][j] == OUT_PASS_FORCED) extra[u][r.bucket] = at(extra[u], r.bucket) + 1;
        end
      end
      if (keep) log.push_back(r);
    endfunction

    // Window sum S_u(a) as a readout of cycle a + 1 shows it
    function int sum_after(int u, longint a);
      longint k = -1;
      int n = 0;
      foreach (log[i]) if (log[i].cycle == a + 1) k = log[i].bucket;
      if (k < 0) return -1;
      foreach (log[i])
        if (log[i].cycle <= a && log[i].bucket > k - NUM_BUCKETS)
          for (int s = 0; s < NUM_SUBCH; s++) n += log[i].passed(s, u);
      return n;
    endfunction
  endclass

  // BASE TEST
  // Activate-heavy traffic from tq_thr_test on a window of 256 cycles, the tenant map, limits and
  // class mixes of the test, and the decisions recorded at the ports
  class tq_tenant_directed_test extends tq_thr_test;
    int tenant_map[NUM_REQ_CLASSES];
    int tenant_limit[MAX_TENANTS];
    int act_step = 'hFFFF;
    int min_share = 1;
    int starve = 'hFFFF;
    tq_tenant_watch watch;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
      foreach (tenant_map[k]) tenant_map[k] = 0;
      foreach (tenant_limit[u]) tenant_limit[u] = 'hFFFF;
    endfunction

    function int ceiling_4w();
      return 4 * window_len();
    endfunction

    // Tenant of a class for a map over n tenants, class k to k % n
    function void spread(int n);
      foreach (tenant_map[k]) tenant_map[k] = k % n;
    endfunction

    // The tenant with the highest index, idle unless a test maps a class to it
    function int idle_tenant();
      return NUM_TENANTS - 1;
    endfunction

    task write_tenants();
      bit [31:0] map[2] = '{0, 0};
      foreach (tenant_map[k]) map[k/8] |= 32'(tenant_map[k] & 7) << (4 * (k % 8));
      reg_write(REG_TENANT_MAP0, map[0]);
      reg_write(REG_TENANT_MAP0 + 12'd4, map[1]);
      for (int u = 0; u < MAX_TENANTS; u++) reg_write(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), tenant_limit[u]);
    endtask

    // Window, starvation bound, ramp and minimum share, then the tenant registers and MODE, in one
    // commit
    task setup_tenants(int mode);
      base_setup(starve);
      reg_write(REG_RAMP, {6'h0, 10'd1023, 16'(act_step)});
      reg_write(REG_MIN_SHARE, min_share);
      write_tenants();
      reg_write(REG_MODE, mode);
      reg_commit();
    endtask

    // Class mix of one subchannel's scheduler, weights by class
    function void set_classes(int s, int weight[NUM_REQ_CLASSES]);
      tq_cmd_cfg c = new env.sched[s].cfg;
      c.class_weight = weight;
      env.sched[s].cfg = c;
    endfunction

    function void classes_from(int s, int first, int last);
      int w[NUM_REQ_CLASSES];
      foreach (w[k]) w[k] = k >= first && k <= last;
      set_classes(s, w);
    endfunction

    task start_watch();
      watch = new(env, vif, avif);
      watch.run();
    endtask

    task check_active_limit(int u, int expected);
      bit [31:0] data;
      reg_read(REG_TENANT_ACT_LIMIT0 + ACTIVE_OFFSET + 12'(4 * u), data);
      if (data !== 32'(expected))
        fail($sformatf("active TENANT_ACT_LIMIT%0d reads %0d, expected %0d", u, data, expected));
    endtask

    task check_clamp_flag(int u, bit expected);
      bit [31:0] data;
      reg_read(REG_CLAMP_FLAGS1, data);
      if (data[CLF_TENANT_LIMIT0 + u - 32] !== expected)
        fail($sformatf("clamp flag of TENANT_ACT_LIMIT%0d reads %0d, expected %0d", u,
                       data[CLF_TENANT_LIMIT0 + u - 32], expected));
    endtask

    // Bucket of the first decision from cycle c on
    function longint bucket_from(longint c);
      foreach (watch.log[i]) if (watch.log[i].cycle >= c) return watch.log[i].bucket;
      return -1;
    endfunction

    // Every window of tenant u ending with buckets first..last holds at most its limit beyond its
    // minimum-share and forced passes; returns the largest plain count
    function int tenant_windows(int u, int limit, longint first, longint last);
      int most = 0;
      for (longint k = first; k <= last; k++) begin
        int n = watch.window(u, k, 1);
        if (n > most) most = n;
        if (n > limit) begin
          fail($sformatf("tenant %0d passed %0d activates beyond its minimum-share and forced ones in the window of bucket %0d, limit %0d",
                         u, n, k, limit));
          break;
        end
      end
      return most;
    endfunction

    // Leave-outs by the throttles that refused them, from the recorded decisions
    function int count_withheld(int mask, int only, int u = -1);
      int n = 0;
      foreach (watch.log[i]) begin
        tq_tenant_decision r = watch.log[i];
        for (int s = 0; s < NUM_SUBCH; s++)
          for (int j = 0; j < NUM_CAND; j++)
            if (r.mine(s, j, u) && !r.accepted[s][j] && r.res[s][j] == OUT_THROTTLE &&
                (r.cause[s][j] & mask) == mask && (only == 0 || (r.cause[s][j] & ~mask) == 0))
              n++;
      end
      return n;
    endfunction

    // Leave-outs of tenant u in one decision that the model puts down to its tenant budget
    function int count_one(tq_tenant_decision r, int u);
      int n = 0;
      for (int s = 0; s < NUM_SUBCH; s++)
        for (int j = 0; j < NUM_CAND; j++)
          n += r.mine(s, j, u) && !r.accepted[s][j] && r.res[s][j] == OUT_THROTTLE && (r.cause[s][j] & CAUSE_TENANT) != 0;
      return n;
    endfunction

    // TENANT_WITHHELD against the tenant withholds the model counted
    task check_tenant_withheld();
      for (int u = 0; u < NUM_TENANTS; u++) begin
        bit [31:0] data;
        reg_read(REG_TENANT_WITHHELD0 + 12'(4 * u), data);
        if (data !== 32'(env.model.n_tenant_withheld[u]))
          fail($sformatf("TENANT_WITHHELD%0d reads %0d, the model counted %0d", u, data, env.model.n_tenant_withheld[u]));
      end
    endtask
  endclass

  // ZERO LIMIT: a limit written as zero in the middle of a window becomes 1. The window keeps its
  // counts, so the tenant's passes stop and resume only once every older activate has dropped out.
  // A commit that cleared the window, or a zero read as no limit, lets activates pass with older
  // ones still counted.
  class test_tenant_zero_limit extends tq_tenant_directed_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int held = 1;
      longint c, drained = -1, resumed = -1;
      int at_commit = -1, early = 0, checked = 0;
      spread(4);
      foreach (tenant_limit[u]) tenant_limit[u] = ceiling_4w();
      tenant_limit[held] = 48;
      setup_tenants(1 << MODE_TENANT);
      start_watch();
      env.start_traffic();
      run_for(3000 + $urandom_range(200));

      reg_write(REG_CLAMP_FLAGS1, 32'hFFFF_FFFF);
      reg_write(REG_TENANT_ACT_LIMIT0 + 12'(4 * held), 0);
      reg_commit();
      c = env.commit_cycle;
      run_for(4 * window_len() + 600);
      env.drain_traffic();
      check_active_limit(held, 1);
      check_clamp_flag(held, 1'b1);

      // The new limit reaches the permits of decision c + 4: the active set in c + 1, the ramp
      // target in c + 2 and the limit in c + 3.
      foreach (watch.log[i]) begin
        tq_tenant_decision r = watch.log[i];
        int n = 0;
        if (r.cycle <= c) continue;
        if (at_commit < 0) at_commit = r.sum[held];
        for (int s = 0; s < NUM_SUBCH; s++) n += r.passed(s, held) - r.beyond(s, held);
        if (r.cycle < c + 4) begin
          early += n;
          continue;
        end
        checked++;
        if (drained < 0 && r.sum[held] == 0) drained = r.cycle;
        if (n > 0 && drained >= 0 && resumed < 0) resumed = r.cycle;
        if (n > (r.sum[held] == 0 ? 1 : 0))
          fail($sformatf("decision %0d passed %0d activates of tenant %0d at limit 1 with %0d in its window", r.cycle, n,
                         held, r.sum[held]));
      end
      $display("MEASURED %s seed=%0d tenant=%0d commit_cycle=%0d window_at_commit=%0d passes_in_two_cycles_after=%0d window_drained_cycles=%0d resumed_cycles=%0d decisions_checked=%0d",
               name, seed, held, c, at_commit, early, drained < 0 ? -1 : drained - c, resumed < 0 ? -1 : resumed - c,
               checked);
      if (at_commit < 2) fail($sformatf("tenant %0d held only %0d activates when its limit was zeroed", held, at_commit));
      if (drained < 0) fail("the window never drained");
      else if (drained - c > window_len() + bucket_len + 8)
        fail($sformatf("the window took %0d cycles to drain, more than one window", drained - c));
      if (resumed < 0) fail($sformatf("tenant %0d never passed again at limit 1", held));
      check_activity();
    endtask
  endclass

  // MODE CLEARED: tenant 0 held at its limit under saturating demand, then MODE.TENANT cleared. Its
  // ramped limit climbs to the ceiling by RAMP.ACT_STEP per bucket, so the window grows by at most
  // a step per bucket. A tenant made unbound at once by the clear releases its backlog in the
  // first bucket and breaks the bound of the second.
  class test_tenant_mode_clear extends tq_tenant_directed_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int limit = 24 + 8 * $urandom_range(2);
      longint c, k0, last;
      int closest = -1 << 30, held_before = 0, after, ramp_buckets = -1;
      act_step = 4 + 4 * $urandom_range(1);
      foreach (tenant_map[k]) tenant_map[k] = k < 12 ? 0 : 1;
      foreach (tenant_limit[u]) tenant_limit[u] = ceiling_4w();
      tenant_limit[0] = limit;
      setup_tenants(1 << MODE_TENANT);
      start_watch();
      env.start_traffic();
      run_for(3000 + $urandom_range(200));
      reg_write(REG_MODE, 0);
      reg_commit();
      c = env.commit_cycle;
      run_for(3000);
      last = env.model.tb.bucket - 2;
      env.drain_traffic();

      // The commit falls in the last cycle of a bucket, so bucket k0 starts right after it and
      // the limit is limit + j * step from the start of bucket k0 + j
      k0 = bucket_from(c + 1);
      for (longint k = k0 - 8; k < k0; k++) if (watch.window(0, k) > held_before) held_before = watch.window(0, k);
      for (longint k = k0; k <= last; k++) begin
        int n = watch.window(0, k, 1), bound = limit + act_step * int'(k - k0);
        if (n - bound > closest) closest = n - bound;
        if (ramp_buckets < 0 && n >= limit + 8 * act_step) ramp_buckets = int'(k - k0);
        if (n > bound) begin
          fail($sformatf("tenant 0 passed %0d activates in the window of bucket %0d, %0d buckets after MODE.TENANT cleared; bound %0d + %0d x %0d",
                         n, k, k - k0, limit, act_step, k - k0));
          break;
        end
      end
      after = watch.window(0, last, 1);
      $display("MEASURED %s seed=%0d limit=%0d act_step=%0d most_in_window_before_clear=%0d window_at_end=%0d closest_to_ramp_bound=%0d buckets_to_rise_8_steps=%0d buckets_checked=%0d",
               name, seed, limit, act_step, held_before, after, closest, ramp_buckets, last - k0 + 1);
      if (held_before < limit)
        fail($sformatf("tenant 0 reached only %0d activates of its limit %0d before the clear", held_before, limit));
      if (ramp_buckets < 0) fail("tenant 0 did not rise eight steps above its old limit after the clear");
      check_activity();
    endtask
  endclass

  // REMAP (T3): classes 0 to 3 on tenant 0 at its limit, then a commit moves class 3 to the idle
  // tenant with a high limit. The idle tenant restarts its ramped limit at its window sum (0) and
  // rises by RAMP.ACT_STEP per bucket, so the backlog of class 3 leaves at the ramp. With the
  // plan's rule the new tenant sat at its limit and passed the backlog at full width.
  class test_tenant_remap extends tq_tenant_directed_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int idle = idle_tenant(), most = 0, first_bucket = -1, at_bound = 0, held_back = 0, passed = 0;
      longint c, k0, last;
      act_step = 4 + 4 * $urandom_range(1);
      foreach (tenant_map[k]) tenant_map[k] = k < 4 ? 0 : 1;
      foreach (tenant_limit[u]) tenant_limit[u] = ceiling_4w();
      tenant_limit[0] = 40 + 8 * $urandom_range(2);
      tenant_limit[idle] = 512;
      setup_tenants(1 << MODE_TENANT);
      foreach (env.sched[s]) classes_from(s, 0, 3);
      start_watch();
      env.start_traffic();
      run_for(3000 + $urandom_range(200));

      tenant_map[3] = idle;
      write_tenants();
      reg_commit();
      c = env.commit_cycle;
      run_for(3000);
      last = env.model.tb.bucket - 2;
      env.drain_traffic();

      // From decision c + 2 the tap maps class 3 with the new map. The limit restarts at the
      // window sum of the commit cycle, 0, and steps up at the end of every bucket from k0 on.
      k0 = bucket_from(c + 1);
      for (longint k = k0; k <= last; k++) begin
        int n = watch.window(idle, k, 1), bound = act_step * int'(k - k0);
        if (n > most) most = n;
        if (n == bound && bound > 0) at_bound++;
        passed += watch.bucket_acts(idle, k);
        if (first_bucket < 0 && watch.bucket_acts(idle, k) > 0) first_bucket = int'(k - k0);
        if (n > bound) begin
          fail($sformatf("tenant %0d passed %0d activates in the window of bucket %0d, %0d buckets after it gained class 3; bound %0d x %0d",
                         idle, n, k, k - k0, act_step, k - k0));
          break;
        end
      end

      // the backlog of class 3 that the ramp held back in the first four buckets
      foreach (watch.log[i])
        if (watch.log[i].bucket >= k0 && watch.log[i].bucket < k0 + 4) held_back += count_one(watch.log[i], idle);
      $display("MEASURED %s seed=%0d tenant0_limit=%0d act_step=%0d withheld_in_first_4_buckets=%0d first_bucket_with_a_pass=%0d buckets_at_ramp_bound=%0d passed=%0d most_in_a_window=%0d buckets_checked=%0d",
               name, seed, tenant_limit[0], act_step, held_back, first_bucket, at_bound, passed, most, last - k0 + 1);
      if (watch.window(idle, k0 - 1) != 0) fail($sformatf("tenant %0d was not idle before the remap", idle));
      if (held_back < act_step)
        fail($sformatf("only %0d activates of tenant %0d were withheld in the first four buckets, too small a backlog", held_back,
                       idle));
      if (at_bound == 0) fail("the window of the new tenant never reached its ramp");
      check_activity();
    endtask
  endclass

  // LAST UNIT (T1): static budget and tenant mode, tenant 0 alone with its limit clamped to the
  // channel limit, replays on both subchannels. The channel and the tenant headroom are the same
  // number, and the shared split gives their last units to one subchannel. With a flag of its own
  // per split the plan gave the channel's last unit to one subchannel and the tenant's to the other,
  // so with demand on both sides neither passed; such a wasted unit is an error here.
  // Splits with flags of their own that see the same headroom and demand set and clear them
  // together, so with their alternation in phase the fault forms only where the flags were set
  // apart before. After a first part at the channel limit, each round therefore holds the tenant
  // one or two activates below it for a short time, where the tenant split withholds at every
  // replay and the channel split only when both subchannels offer at once, and then returns it to
  // the channel limit. A unit is wasted whenever both headrooms have room and nothing passes.
  class test_tenant_last_unit extends tq_tenant_directed_test;
    localparam int SPAN = 3 * NUM_BUCKETS;
    localparam int ROUNDS = 48;
    localparam int TIGHT_CYCLES = 40;  // beside the commit's own wait
    localparam int LOOSE_CYCLES = 120;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int limit = 32 + 8 * $urandom_range(2);
      longint c, first, last, rounds_from;
      int last_units[2], checked[2], wasted[2], below = 0, fewest[NUM_SUBCH], windows = 0;
      int per_bucket[NUM_SUBCH][longint];
      foreach (tenant_limit[u]) tenant_limit[u] = ceiling_4w();
      set_all_limits(ceiling_c(), 2 * ceiling_c(), limit, 1);
      setup_tenants((1 << MODE_BUDGET) | (1 << MODE_TENANT));
      c = env.commit_cycle;
      check_active_limit(0, limit);
      check_clamp_flag(0, 1'b1);
      start_watch();
      env.start_traffic();
      run_for(6000 + $urandom_range(500));

      // ROUNDS BELOW AND AT THE CHANNEL LIMIT
      rounds_from = env.cycle;
      repeat (ROUNDS) begin
        reg_write(REG_TENANT_ACT_LIMIT0, limit - 1 - $urandom_range(1));
        reg_commit();
        run_for(TIGHT_CYCLES + $urandom_range(TIGHT_CYCLES));
        reg_write(REG_TENANT_ACT_LIMIT0, ceiling_4w());
        reg_commit();
        run_for(LOOSE_CYCLES + $urandom_range(LOOSE_CYCLES / 2));
      end
      last = env.model.tb.bucket - 2;
      env.drain_traffic();
      check_active_limit(0, limit);

      // WASTED UNITS
      // The tenant limit of a decision is taken only where the model's ramped limit is the same
      // for it and the decision before, so a step of the limit is never misread by a cycle.
      first = c + 2 * window_len();
      foreach (fewest[s]) fewest[s] = 1 << 30;
      foreach (checked[k]) begin
        checked[k] = 0;
        last_units[k] = 0;
        wasted[k] = 0;
      end
      foreach (watch.log[i]) begin
        tq_tenant_decision r = watch.log[i];
        int h = limit - r.chan_sum, other = 0, part = r.cycle >= rounds_from;
        int tenant_limit_now = r.limit[0];
        bit all_free = 1'b1;
        if (r.cycle < first) continue;
        for (int s = 0; s < NUM_SUBCH; s++)
          per_bucket[s][r.bucket] = tq_tenant_watch::at(per_bucket[s], r.bucket) + r.passed(s) - r.beyond(s);
        if (i == 0 || watch.log[i-1].cycle != r.cycle - 1 || watch.log[i-1].limit[0] != tenant_limit_now) continue;
        for (int s = 0; s < NUM_SUBCH; s++)
          for (int j = 0; j < NUM_CAND; j++) begin
            if (!r.act[s][j]) continue;
            if (!r.free[s][j]) all_free = 1'b0;
            if (r.res[s][j] == OUT_THROTTLE && (r.cause[s][j] & ~(CAUSE_CHAN | CAUSE_TENANT)) != 0) other++;
          end
        if (tenant_limit_now - r.sum[0] < h) h = tenant_limit_now - r.sum[0];
        if (h > 4) h = 4;
        if (h < 1 || !all_free || other > 0 || r.offered(0) == 0 || r.offered(1) == 0) continue;
        checked[part]++;
        if (tenant_limit_now < limit) below++;
        if (h == 1) last_units[part]++;
        if (r.passed(0) + r.passed(1) == 0) begin
          wasted[part]++;
          if (wasted[0] + wasted[1] <= 10)
            fail($sformatf("decision %0d: channel headroom %0d and tenant headroom %0d, activates offered free on both subchannels, none passed",
                           r.cycle, limit - r.chan_sum, tenant_limit_now - r.sum[0]));
        end
      end

      // every span of three windows after the first two holds activates of both subchannels
      // beyond their shares
      for (longint k = bucket_from(first) + SPAN - 1; k <= last; k++) begin
        windows++;
        for (int s = 0; s < NUM_SUBCH; s++) begin
          int n = 0;
          for (longint b = k - SPAN + 1; b <= k; b++) n += tq_tenant_watch::at(per_bucket[s], b);
          if (n < fewest[s]) fewest[s] = n;
        end
      end
      $display("MEASURED %s seed=%0d limit=%0d at_the_channel_limit: decisions_with_headroom_and_demand_on_both=%0d with_the_last_unit=%0d wasted_units=%0d rounds=%0d: decisions=%0d with_the_tenant_below=%0d with_the_last_unit=%0d wasted_units=%0d spans=%0d fewest_per_three_windows sub0=%0d sub1=%0d",
               name, seed, limit, checked[0], last_units[0], wasted[0], ROUNDS, checked[1], below, last_units[1], wasted[1],
               windows, fewest[0], fewest[1]);
      foreach (last_units[k])
        if (last_units[k] == 0)
          fail($sformatf("no decision %s met the last unit with demand on both subchannels", k > 0 ? "in the rounds" : "before the rounds"));
      if (below == 0) fail("no decision with the tenant below the channel limit was judged");
      if (windows == 0) fail("no whole window to measure");
      foreach (fewest[s])
        if (fewest[s] < 1) fail($sformatf("subchannel %0d passed nothing beyond its shares in three windows", s));
      check_activity();
    endtask
  endclass

  // DEMAND SPLIT (T4): tenant 2 offers its activates on subchannel 0 only. Whenever its headroom
  // covers the activates that would pass with no throttle, all of them pass. The plan split the
  // headroom 1/1 without looking at the demand and withheld one of two with a headroom of 2.
  class test_tenant_split_demand extends tq_tenant_directed_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int u = 2, limit = 32 + 8 * $urandom_range(2);
      int w[NUM_REQ_CLASSES];
      int pairs = 0, covered = 0, missed = 0, stray = 0;
      longint c;
      spread(NUM_TENANTS);
      foreach (tenant_limit[t]) tenant_limit[t] = ceiling_4w();
      tenant_limit[u] = limit;
      setup_tenants(1 << MODE_TENANT);
      c = env.commit_cycle;
      foreach (w[k]) w[k] = tenant_map[k] == u;
      set_classes(0, w);
      foreach (w[k]) w[k] = tenant_map[k] != u;
      set_classes(1, w);
      start_watch();
      env.start_traffic();
      run_for(6000 + $urandom_range(500));
      env.drain_traffic();

      foreach (watch.log[i]) begin
        tq_tenant_decision r = watch.log[i];
        int h = limit - r.sum[u], e = r.free_acts(0, u), p = 0;
        if (r.cycle < c + 4) continue;
        stray += r.offered(1, u);
        if (h > 4) h = 4;
        if (e > NUM_PASS) e = NUM_PASS;
        if (e == 0 || h < e) continue;
        covered++;
        if (h == 2 && e == 2) pairs++;
        for (int j = 0; j < NUM_CAND; j++) p += r.mine(0, j, u) && r.free[0][j] && r.accepted[0][j];
        if (p < e) begin
          missed++;
          if (missed <= 10)
            fail($sformatf("decision %0d: tenant %0d headroom %0d covers its %0d free activates on subchannel 0, %0d passed",
                           r.cycle, u, h, e, p));
        end
      end
      $display("MEASURED %s seed=%0d tenant=%0d limit=%0d decisions_with_headroom_covering_demand=%0d with_headroom_2_and_two_activates=%0d missed=%0d most_in_a_window=%0d",
               name, seed, u, limit, covered, pairs, missed, tenant_windows(u, limit, bucket_from(c + 4) + NUM_BUCKETS,
                                                                            env.model.tb.bucket - 2));
      if (stray > 0) fail($sformatf("subchannel 1 offered %0d activates of tenant %0d", stray, u));
      if (pairs == 0) fail("no decision had a headroom of 2 with two activates on subchannel 0");
      check_activity();
    endtask
  endclass

  // TENANT AND RANK LIMITS: both bind, alone and together; every leave-out names the throttles
  // that refused it, and each scope keeps its own bound
  class test_tenant_rank_limits extends tq_tenant_directed_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int rank_lim[NUM_SUBCH][NUM_RANKS], subch_lim[NUM_SUBCH], chan_lim;
      int m, f, most[4];
      longint first, last;
      spread(4);
      foreach (tenant_limit[u]) tenant_limit[u] = ceiling_4w();
      // The rank limits cap each tenant's traffic in proportion to the ranks of the build, so the
      // tenant limits scale with the ranks to bind beside them
      for (int u = 0; u < 4; u++) tenant_limit[u] = (24 + 8 * u + $urandom_range(4)) * NUM_RANKS / 4;
      foreach (rank_lim[s, r]) rank_lim[s][r] = $urandom_range(20, 12);
      foreach (subch_lim[s]) subch_lim[s] = 2 * ceiling_c();
      chan_lim = 4 * ceiling_c();
      set_rank_limits(rank_lim);
      setup_tenants((1 << MODE_BUDGET) | (1 << MODE_TENANT));
      start_watch();
      env.start_traffic();
      run_for(6000 + $urandom_range(500));
      last = env.model.tb.bucket - 2;
      env.drain_traffic();

      first = bucket_from(env.commit_cycle + 4) + NUM_BUCKETS;
      void'(window_bound("rank limits", rank_lim, subch_lim, chan_lim, min_share, first, last, m, f));
      for (int u = 0; u < 4; u++) most[u] = tenant_windows(u, tenant_limit[u], first, last);
      $display("MEASURED %s seed=%0d withheld rank_only=%0d tenant_only=%0d rank_and_tenant=%0d most_per_window t0=%0d/%0d t1=%0d/%0d t2=%0d/%0d t3=%0d/%0d",
               name, seed, count_withheld(CAUSE_RANK, 1), count_withheld(CAUSE_TENANT, 1),
               count_withheld(CAUSE_RANK | CAUSE_TENANT, 0), most[0], tenant_limit[0], most[1], tenant_limit[1],
               most[2], tenant_limit[2], most[3], tenant_limit[3]);
      if (count_withheld(CAUSE_RANK, 1) == 0) fail("no activate was withheld by its rank limit alone");
      if (count_withheld(CAUSE_TENANT, 1) == 0) fail("no activate was withheld by its tenant limit alone");
      if (count_withheld(CAUSE_RANK | CAUSE_TENANT, 0) == 0) fail("no activate was withheld by both limits");
      check_tenant_withheld();
      check_activity();
    endtask
  endclass

  // EMERGENCY OVER TENANT LIMITS: the emergency activate limit applies on top of the tenant limits,
  // under the minimum share too. Windows inside the emergency hold at most EMER_ACT_LIMIT per rank
  // beyond forced passes, and the tenant bounds hold throughout.
  class test_tenant_emergency extends tq_tenant_directed_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int emer = $urandom_range(8, 5), worst = 0, share_withheld = 0;
      longint rise, fall, first, last;
      spread(4);
      foreach (tenant_limit[u]) tenant_limit[u] = ceiling_4w();
      tenant_limit[0] = 12;
      for (int u = 1; u < 4; u++) tenant_limit[u] = 48;
      reg_write(REG_EMER_ACT_LIMIT, emer);
      setup_tenants(1 << MODE_TENANT);
      start_watch();
      env.start_traffic();
      run_for(2000);
      pwr_vif.emergency = 1'b1;
      rise = env.cycle;
      run_for(4000);
      pwr_vif.emergency = 1'b0;
      fall = env.cycle;
      last = env.model.tb.bucket - 2;
      run_for(1500);
      env.drain_traffic();

      // windows wholly inside the qualified level, which follows the pin within a few cycles
      first = bucket_from(rise + 8) + NUM_BUCKETS;
      for (longint k = first; k <= last; k++)
        for (int s = 0; s < NUM_SUBCH; s++)
          for (int r = 0; r < NUM_RANKS; r++) begin
            int n = env.model.window_acts(s, r, k) - env.model.window_acts(s, r, k, 1);
            if (n > worst) worst = n;
            if (n > emer) fail($sformatf("rank %0d.%0d passed %0d activates beyond forced ones in the window of bucket %0d under emergency, limit %0d",
                                         s, r, n, k, emer));
          end
      foreach (watch.log[i])
        for (int s = 0; s < NUM_SUBCH; s++)
          for (int j = 0; j < NUM_CAND; j++)
            share_withheld += watch.log[i].act[s][j] && watch.log[i].share[s][j] && !watch.log[i].accepted[s][j] &&
                              watch.log[i].res[s][j] == OUT_THROTTLE;
      void'(tenant_windows(0, tenant_limit[0], bucket_from(env.commit_cycle + 4) + NUM_BUCKETS,
                           env.model.tb.bucket - 2));
      $display("MEASURED %s seed=%0d emer_act_limit=%0d most_per_rank_window=%0d windows=%0d withheld emergency_only=%0d tenant_only=%0d both=%0d under_minimum_share=%0d",
               name, seed, emer, worst, last - first + 1, count_withheld(CAUSE_EMER, 1), count_withheld(CAUSE_TENANT, 1),
               count_withheld(CAUSE_EMER | CAUSE_TENANT, 0), share_withheld);
      if (last < first) fail("no whole window inside the emergency");
      if (count_withheld(CAUSE_EMER | CAUSE_TENANT, 0) == 0) fail("no activate was withheld by the emergency and its tenant together");
      if (count_withheld(CAUSE_TENANT, 1) == 0) fail("no activate was withheld by its tenant limit alone");
      if (fall - rise < 4 * window_len()) fail("the emergency was too missed");
      check_tenant_withheld();
      check_activity();
    endtask
  endclass

  // POWER CAP OVER TENANT LIMITS: the energy credit and a tenant limit both bind. The block's
  // accepts steer the model, which puts every leave-out down to the throttles that refused it or,
  // where it would pass, to the credit, and the credit may not withhold what it never may.
  class test_tenant_credit extends tq_tenant_directed_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      // Fewer ranks offer less command power, so the budget scales with them to stay binding
      int budget = (250 + 50 * $urandom_range(3)) * NUM_RANKS / 4;
      tq_cmd_ref_model m = env.model;
      longint tenant_total = 0;
      spread(4);
      foreach (tenant_limit[u]) tenant_limit[u] = ceiling_4w();
      tenant_limit[0] = 16;
      tenant_limit[1] = 32;
      pin_budget(budget);
      cfg.exact = 1'b0;
      m.credit_only = 1'b1;
      setup_tenants((1 << MODE_PWRCAP) | (1 << MODE_TENANT));
      start_watch();
      env.start_traffic();
      run_for(6000 + $urandom_range(500));
      env.drain_traffic();

      foreach (m.n_tenant_withheld[u]) tenant_total += m.n_tenant_withheld[u];
      $display("MEASURED %s seed=%0d budget_mw=%0d credit_leave_outs act=%0d rd=%0d wr=%0d tenant_withheld=%0d credit_errors=%0d pass_errors=%0d share_errors=%0d",
               name, seed, budget, m.credit_left[0][0] + m.credit_left[1][0], m.credit_left[0][1] + m.credit_left[1][1],
               m.credit_left[0][2] + m.credit_left[1][2], tenant_total, m.credit_errors, m.pass_errors, m.share_errors);
      if (m.credit_left_total() == 0) fail("the energy credit withheld nothing");
      if (tenant_total == 0) fail("no activate was withheld by its tenant limit");
      if (m.credit_errors > 0) fail($sformatf("%0d leave-outs that the energy credit may not make", m.credit_errors));
      if (m.pass_errors > 0) fail($sformatf("%0d passes the reference model leaves out", m.pass_errors));
      if (m.share_errors > 0) fail($sformatf("%0d activates withheld under the minimum share", m.share_errors));
      check_tenant_withheld();
    endtask
  endclass

  // STARVATION WITH A TENANT EXHAUSTED: tenant 1 at limit 1 and a missed STARVE_BOUND. The guard
  // forces the oldest command of a starving bank within the bound, and the forced pass is charged
  // to the tenant, so the tenant's next ordinary pass waits for it to drop out of the window. A
  // guard whose passes went uncharged would let that pass through early.
  class test_tenant_starve extends tq_tenant_directed_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int held = 1, forced = 0, plain = 0, sums = 0;
      longint c;
      starve = 16 * $urandom_range(6, 4);
      spread(4);
      foreach (tenant_limit[u]) tenant_limit[u] = ceiling_4w();
      tenant_limit[held] = 0;
      setup_tenants(1 << MODE_TENANT);
      c = env.commit_cycle;
      start_watch();
      env.start_traffic();
      repeat (8) begin
        bit [31:0] data;
        int expected;
        run_for(700 + $urandom_range(100));
        reg_read(REG_TENANT_SUM0 + 12'(4 * held), data);
        expected = watch.sum_after(held, watch.last_first);
        sums++;
        if (data !== 32'(expected))
          fail($sformatf("TENANT_SUM%0d read in access cycle %0d returned %0d, the ports give %0d", held, watch.last_first,
                         data, expected));
      end
      env.drain_traffic();

      foreach (watch.log[i]) begin
        tq_tenant_decision r = watch.log[i];
        int n = 0;
        if (r.cycle < c + 4) continue;
        for (int s = 0; s < NUM_SUBCH; s++) begin
          forced += r.forced(s, held);
          n += r.passed(s, held) - r.beyond(s, held);
        end
        plain += n;
        if (n > (r.sum[held] == 0 ? 1 : 0))
          fail($sformatf("decision %0d passed %0d activates of tenant %0d at limit 1 with %0d in its window", r.cycle, n,
                         held, r.sum[held]));
      end
      $display("MEASURED %s seed=%0d starve_bound=%0d forced_tenant_activates=%0d plain_tenant_activates=%0d throttled_again_after_bound=%0d longest_wait_from_first_throttle act=%0d tenant_sum_reads=%0d",
               name, seed, starve, forced, plain, env.over_bound, env.max_throttle_wait[0], sums);
      if (forced == 0) fail($sformatf("the guard forced no activate of tenant %0d", held));
      if (env.over_bound > 0)
        fail($sformatf("%0d commands throttled again %0d cycles or more after their first throttle leave-out", env.over_bound,
                       starve));
      check_activity();
    endtask
  endclass

  // POWER-CAP STEP WITH A TENANT HELD AT ITS BUDGET (T2)
  // The idle tenant takes a quarter of the classes under a small limit, so its activates replay
  // at the limit while the credit holds the rest. The loop's integrator must rise on a step up.
  // Under the plan's anti-windup the tenant's withholds outnumbered the credit's and froze it, and
  // the power settled missed of the limit.
  class test_tenant_pwr_step extends test_pwr_cap;
    int held_limit = 4;
    int held_classes = 4;  // the highest classes, mapped to the held tenant
    int lo_pct = 60, up_pct = 85;  // limits between the floor and the uncapped power
    longint tenant_block[$];

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      mix = "mixed";
      super.configure();
      tail = 2 * period;
      void'($value$plusargs("held_limit=%d", held_limit));
      void'($value$plusargs("held_classes=%d", held_classes));
      void'($value$plusargs("lo_pct=%d", lo_pct));
      void'($value$plusargs("up_pct=%d", up_pct));
    endfunction

    function longint tenant_total();
      longint n = 0;
      foreach (env.model.n_tenant_withheld[u]) n += env.model.n_tenant_withheld[u];
      return n;
    endfunction

    task hold_tenant();
      bit [31:0] map[2] = '{0, 0};
      int idle = NUM_TENANTS - 1;
      for (int k = NUM_REQ_CLASSES - held_classes; k < NUM_REQ_CLASSES; k++) map[k/8] |= 32'(idle) << (4 * (k % 8));
      reg_write(REG_TENANT_MAP0, map[0]);
      reg_write(REG_TENANT_MAP0 + 12'd4, map[1]);
      for (int u = 0; u < MAX_TENANTS; u++)
        reg_write(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), u == idle ? held_limit : 16 * 4 * bucket_len);
    endtask

    // Tenant withholds per block of the step, next to the credit's own in block_held
    task count_blocks(longint t0);
      int blocks = (settle_limit + tail) / period;
      longint mark = tenant_total();
      tenant_block.delete();
      for (int k = 0; k < blocks; k++) begin
        while (now() < t0 + (k + 1) * period) wait_cycles(1);
        tenant_block.push_back(tenant_total() - mark);
        mark = tenant_total();
      end
    endtask

    // Registers written after the held tenant's map and before the tenant mode
    virtual task prepare_traffic();
    endtask

    // HELD TENANT, UNCAPPED POWER AND THE TWO LIMITS
    task start_held(output real p0, output int l_lo, output int l_up, input string where);
      int l_hi, l_mid, l_top;

      start_pwr();
      program_weights();
      program_loop(20000);
      hold_tenant();
      prepare_traffic();
      reg_write(REG_MODE, 1 << MODE_TENANT);
      reg_commit();
      start_telemetry();
      traffic(64'd10_000_000);
      uncapped(p0, l_hi, l_mid, l_top);
      l_lo = int'(floor_mw() + lo_pct / 100.0 * (p0 - floor_mw()));
      l_up = int'(floor_mw() + up_pct / 100.0 * (p0 - floor_mw()));
      $display("INFO %s held tenant with %0d classes%s and limit %0d, step from %0d to %0d mW", name, held_classes,
               where, held_limit, l_lo, l_up);
    endtask

    // The power cap at the lower limit for the given periods, then the step up, followed until the
    // step is judged and counted per block. first_step is the number of loop steps before it.
    task step_up(int l_lo, int l_up, int periods, output longint t2, output int first_step);
      longint t1;

      commit_limit(l_lo, t1);
      take_apb();
      reg_write(REG_MODE, (1 << MODE_PWRCAP) | (1 << MODE_TENANT));
      reg_commit();
      main_apb = 1'b0;
      wait_cycles(periods * period);

      first_step = probe_steps.size();
      commit_limit(l_up, t2);
      fork
        follow_step(t2);
        count_blocks(t2);
      join
    endtask

    virtual task body();
      longint t2;
      real p0;
      int l_lo, l_up, first_step, below = 0;

      start_held(p0, l_lo, l_up, "");
      step_up(l_lo, l_up, 5, t2, first_step);
      analyze(1, "up", t2, l_up, 1);
      foreach (tenant_block[k]) begin
        $display("INFO %s up block %0d tenant_withheld=%0d credit_only_withheld=%0d", name, k, tenant_block[k],
                 k < block_held.size() ? block_held[k] : -1);
        if (k < block_held.size() && tenant_block[k] <= block_held[k]) below++;
      end
      $display("MEASURED %s seed=%0d held_tenant_limit=%0d blocks_with_tenant_withholds_not_above_credit_only=%0d of %0d",
               name, seed, held_limit, below, tenant_block.size());
      if (tenant_total() == 0) fail("the tenant budget withheld nothing");
      finish_run(p0);
    endtask
  endclass

  // WINDUP ON A HELD TENANT: the case of review finding T2. Subchannel 0 carries only the held
  // classes of tenant 7, whose limit of one activate per window refuses nearly every offer there,
  // and subchannel 1 the other tenants, which only the credit holds back. The tenant's refusals
  // then outnumber the leave-outs with the credit closed in every period, while the credit is still
  // the only throttle that fails on subchannel 1. The loop must settle after a step up as usual.
  class test_tenant_pwr_windup extends test_tenant_pwr_step;
    localparam int HELD_SUBCH = 0;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    // MIN_SHARE of 1 keeps the held activates from passing under the share of their rank. The
    // period is doubled because periods of 6,144 cycles hold 32 and 48 refreshes in turn, a swing of
    // about 33 mW between periods that the loop cannot follow.
    virtual function void configure();
      held_limit = 1;
      held_classes = 8;
      lo_pct = 65;
      up_pct = 85;
      period = 12288;
      super.configure();
    endfunction

    // The held classes go to one subchannel only
    virtual task prepare_traffic();
      reg_write(REG_MIN_SHARE, 1);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        tq_cmd_cfg c = new env.sched[s].cfg;
        foreach (c.class_weight[k]) c.class_weight[k] = (k >= NUM_REQ_CLASSES - held_classes) == (s == HELD_SUBCH);
        env.sched[s].cfg = c;
      end
    endtask

    virtual task body();
      longint t2;
      real p0;
      int l_lo, l_up;
      int first_step, frozen = 0, formed = 0;
      string counts = "";

      start_held(p0, l_lo, l_up, $sformatf(" on subchannel %0d", HELD_SUBCH));
      step_up(l_lo, l_up, 4, t2, first_step);

      // LEAVE-OUTS OF EACH BLOCK
      // Every block must hold the case: more refusals of other throttles than leave-outs with the
      // credit closed, and at least one leave-out of the credit alone
      for (int k = 0; k + 1 < block_edges.size(); k++) begin
        longint closed = block_edges[k+1].credit_out - block_edges[k].credit_out;
        longint other = block_edges[k+1].other_out - block_edges[k].other_out;
        longint only = block_edges[k+1].credit_only - block_edges[k].credit_only;
        counts = {counts, $sformatf(" %0d/%0d/%0d", closed, other, only)};
        if (other > closed && only > 0) formed++;
        else
          fail($sformatf("block %0d after the step: %0d leave-outs with the credit closed, %0d refusals of other throttles and %0d of the credit alone, not the case of T2",
                         k, closed, other, only));
      end
      for (int i = first_step; i < probe_steps.size(); i++) frozen += probe_steps[i].freeze;
      $display("INFO %s closed/other/credit-only leave-outs per block:%s", name, counts);
      analyze(1, "up", t2, l_up, 1);
      $display("MEASURED %s seed=%0d blocks_of_the_case=%0d of %0d loop_steps=%0d frozen=%0d", name, seed, formed,
               block_edges.size() - 1, probe_steps.size() - first_step, frozen);
      if (tenant_total() == 0) fail("the tenant budget withheld nothing");
      finish_run(p0);
    endtask
  endclass

  // RESERVED UNIT: a subchannel that holds its split flag keeps one unit of the channel headroom
  // and of its tenant's headroom until it passes an activate. Subchannel 0 serves one rank under a
  // rank limit of 2, then stops its scheduler with its flag set. Subchannel 1 saturates the
  // channel. Under the rank limit the owner's activate is refused by a rule that no headroom
  // frees, which clears its flag (design-review case H1), so units kept there are only printed.
  // With the scheduler stopped the unit stays kept for as long as the owner cannot pass, so only
  // the starvation guard bounds the other subchannel's waits. Its activates must pass within
  // STARVE_BOUND, one replay and the activate timing of their first throttle leave-out.
  class test_tenant_reserve_wait extends tq_tenant_directed_test;
    localparam int OWNER = 0;
    localparam int OTHER = 1;
    localparam int STOPS = 4;
    localparam int REPLAY = 8;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    // Leave-outs of the other subchannel's free activates by the split alone in a decision where the
    // owner has priority, reserves and passes nothing, while the channel has a unit left
    function int kept_refusals(tq_tenant_decision r);
      int n = 0;
      if (!r.reserve[OWNER] || r.priority_subch != OWNER || r.chan_head < 1 || r.passed(OWNER) > 0) return 0;
      for (int j = 0; j < NUM_CAND; j++)
        n += r.act[OTHER][j] && r.free[OTHER][j] && !r.accepted[OTHER][j] && r.res[OTHER][j] == OUT_THROTTLE &&
             (r.cause[OTHER][j] & ~(CAUSE_CHAN | CAUSE_TENANT)) == 0;
      return n;
    endfunction

    // FIGURES OF ONE FORM
    // Decisions from..to: refusals on a kept unit, the longest reservation and the longest span
    // between the first and last such refusal in it, and the longest wait of the other
    // subchannel's activates from their first throttle leave-out to their pass. The bound assumes
    // that the scheduler offers the command again within a replay, so it is checked on the
    // activates whose offers after that leave-out were never further apart.
    task measure(string form, longint from, longint to, int bound, bit kept_unit = 1'b1);
      int refusals = 0, forced = 0, passes = 0, late_offers = 0;
      longint held = 0, span = 0, wait_most = 0, wait_prompt = 0;
      longint run_start = -1, kept_first = -1, kept_last = -1, prev = -1;
      longint seen[longint], gap[longint];  // by command sequence number
      tq_cmd longest, longest_prompt;
      foreach (watch.log[i]) begin
        tq_tenant_decision r = watch.log[i];
        int n;

        // offers of the other subchannel's activates since their first throttle leave-out
        for (int j = 0; j < NUM_CAND; j++) begin
          tq_cmd x = r.offer.cmd[OTHER][j];
          if (!r.act[OTHER][j] || x == null || x.first_throttle < 0 || r.offer.cycle < x.first_throttle) continue;
          if (seen.exists(x.seq) && (!gap.exists(x.seq) || r.offer.cycle - seen[x.seq] > gap[x.seq]))
            gap[x.seq] = r.offer.cycle - seen[x.seq];
          seen[x.seq] = r.offer.cycle;
        end
        if (r.cycle < from || r.cycle > to) continue;

        // reservations of the owner and refusals on its unit
        if (r.reserve[OWNER] && run_start >= 0 && prev == r.cycle - 1) begin
          if (r.cycle - run_start + 1 > held) held = r.cycle - run_start + 1;
        end else begin
          run_start = r.reserve[OWNER] ? r.cycle : -1;
          kept_first = -1;
        end
        prev = r.cycle;
        n = kept_refusals(r);
        refusals += n;
        if (n > 0) begin
          if (kept_first < 0) kept_first = r.cycle;
          kept_last = r.cycle;
          if (kept_last - kept_first + 1 > span) span = kept_last - kept_first + 1;
        end

        // waits of the other subchannel's passes
        forced += r.forced(OTHER);
        for (int j = 0; j < NUM_CAND; j++) begin
          tq_cmd x = r.offer.cmd[OTHER][j];
          longint w;
          bit prompt;
          if (!r.act[OTHER][j] || !r.accepted[OTHER][j] || x == null) continue;
          passes++;
          if (x.first_throttle < 0) continue;
          w = r.offer.cycle - x.first_throttle;
          prompt = !gap.exists(x.seq) || gap[x.seq] <= REPLAY;
          if (w > wait_most) begin
            wait_most = w;
            longest = x;
          end
          if (prompt && w > wait_prompt) begin
            wait_prompt = w;
            longest_prompt = x;
          end
          if (!prompt && w > bound) late_offers++;
        end
      end
      $display("MEASURED %s seed=%0d form=%s cycles=%0d starve_bound=%0d bound=%0d refusals_on_a_kept_unit=%0d longest_reservation=%0d longest_span_of_refusals=%0d other_activates_passed=%0d forced=%0d longest_wait_from_first_throttle=%0d offered_within_a_replay=%0d beyond_the_bound_with_a_later_offer=%0d",
               name, seed, form, to - from + 1, starve, bound, refusals, held, span, passes, forced, wait_most, wait_prompt,
               late_offers);
      if (longest != null)
        $display("INFO %s %s: longest wait %s, offers (cycle:position:outcome)%s", name, form, longest.image(), longest.trace);
      if (longest_prompt != null && longest_prompt != longest)
        $display("INFO %s %s: longest wait offered within a replay %s, offers%s", name, form, longest_prompt.image(),
                 longest_prompt.trace);
      if (kept_unit && refusals == 0) fail($sformatf("%s: no activate of subchannel %0d was left out on a unit kept for subchannel %0d", form, OTHER, OWNER));
      if (passes == 0) fail($sformatf("%s: no activate of subchannel %0d passed", form, OTHER));
      if (wait_prompt > bound)
        fail($sformatf("%s: an activate of subchannel %0d offered within a replay passed %0d cycles after its first throttle leave-out, bound %0d",
                       form, OTHER, wait_prompt, bound));
    endtask

    virtual task body();
      int limit = 24 + 8 * $urandom_range(1), bound, kept_stops = 0;
      int rank_lim[NUM_SUBCH][NUM_RANKS];
      longint from, stop_at[$], resume_at[$];
      tq_cmd_cfg owner_cfg = new env.sched[OWNER].cfg;
      starve = 32 * $urandom_range(3, 6);
      foreach (tenant_limit[u]) tenant_limit[u] = ceiling_4w();
      foreach (rank_lim[s, r]) rank_lim[s][r] = ceiling_c();
      rank_lim[OWNER][0] = 2;
      set_all_limits(ceiling_c(), 2 * ceiling_c(), limit, 1);
      set_rank_limits(rank_lim);
      owner_cfg.rank_mask = 1;
      env.sched[OWNER].cfg = owner_cfg;
      setup_tenants((1 << MODE_BUDGET) | (1 << MODE_TENANT));
      check_active_limit(0, limit);
      bound = starve + REPLAY + (regs.shadow_field(REG_TIMING, "TFAW") + 7) / 8;
      start_watch();
      env.start_traffic();

      // OWNER HELD BY ITS RANK LIMIT
      run_for(window_len());
      from = env.cycle;
      run_for(4000 + $urandom_range(500));
      measure("rank_limit", from, env.cycle - 1, bound, 1'b0);

      // OWNER'S SCHEDULER STOPPED
      // Every rank of the owner is served again under the ceiling. Each stop starts in the cycle
      // after the model shows the owner's flag set, and lasts well beyond the guard's bound.
      rank_lim[OWNER][0] = ceiling_c();
      set_rank_limits(rank_lim);
      reg_commit();
      owner_cfg = new env.sched[OWNER].cfg;
      owner_cfg.rank_mask = (1 << NUM_RANKS) - 1;
      env.sched[OWNER].cfg = owner_cfg;
      run_for(window_len());
      from = env.cycle;
      repeat (STOPS) begin
        int waited = 0;
        while (!env.model.budget.flag[OWNER] && waited < 4000) begin
          run_for(1);
          waited++;
        end
        if (!env.model.budget.flag[OWNER]) begin
          fail($sformatf("subchannel %0d held no split flag within %0d cycles", OWNER, waited));
          break;
        end
        env.sched[OWNER].enabled = 1'b0;
        stop_at.push_back(env.cycle);
        run_for(2 * starve + 200);
        env.sched[OWNER].enabled = 1'b1;
        resume_at.push_back(env.cycle);
        run_for(300 + $urandom_range(200));
      end
      measure("scheduler_stopped", from, env.cycle - 1, bound);
      foreach (stop_at[k]) begin
        bit kept = 1'b1;
        foreach (watch.log[i])
          if (watch.log[i].cycle >= stop_at[k] + LATENCY + 1 && watch.log[i].cycle < resume_at[k] && !watch.log[i].reserve[OWNER])
            kept = 1'b0;
        kept_stops += kept;
      end
      env.drain_traffic();
      $display("MEASURED %s seed=%0d limit=%0d stops=%0d stop_cycles=%0d stops_with_the_unit_kept_throughout=%0d throttled_again_after_bound=%0d",
               name, seed, limit, stop_at.size(), 2 * starve + 200, kept_stops, env.over_bound);
      if (kept_stops == 0) fail($sformatf("no stop of subchannel %0d's scheduler kept its unit throughout", OWNER));
      if (env.over_bound > 0)
        fail($sformatf("%0d commands throttled again %0d cycles or more after their first throttle leave-out", env.over_bound,
                       starve));
      check_activity();
    endtask
  endclass

  // ABSENT TENANTS: a build with fewer tenants than the register map. Half the classes name a
  // tenant the build does not have, and a map field keeps only its low log2(TQ_TENANTS) bits, so
  // those classes are charged to the tenant that the low bits name. The registers and bits of the
  // absent tenants read 0 and ignore writes without PSLVERR, their clamp flags are never set, and
  // their enable bits raise no TENANT_LIMIT cause, while one present tenant runs at its limit.
  class test_tenant_absent extends tq_tenant_directed_test;
    localparam bit [31:0] PRESENT = 32'((1 << NUM_TENANTS) - 1);
    localparam bit [31:0] ABSENT = 32'hFF & ~PRESENT;

    int held = 1;
    int reads;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    // Tenant of class k by the written map
    function int tenant_of(int k);
      return tenant_map[k] & (NUM_TENANTS - 1);
    endfunction

    task expect_reg(bit [11:0] addr, bit [31:0] expected, string what);
      bit [31:0] data;
      reg_read(addr, data);
      reads++;
      if (data !== expected) fail($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", what, addr, data, expected));
    endtask

    task check_map(bit [11:0] offset, string copy);
      for (int i = 0; i < 2; i++) begin
        bit [31:0] word = '0;
        for (int k = 0; k < 8; k++) word[4*k+:3] = 3'(tenant_of(8 * i + k));
        expect_reg(REG_TENANT_MAP0 + offset + 12'(4 * i), word, $sformatf("%s TENANT_MAP%0d", copy, i));
      end
    endtask

    // Writes to the absent tenants' limits and counters, then reads of every register and bit of
    // theirs. TENANT_AT_LIMIT keeps its present bits through a W1C of the absent ones.
    task check_absent(string when);
      bit [31:0] data, flags;
      reg_read(REG_TENANT_AT_LIMIT, flags);
      for (int u = NUM_TENANTS; u < MAX_TENANTS; u++) begin
        reg_write(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), 32'($urandom_range(1, 4096)));
        reg_write(REG_TENANT_WITHHELD0 + 12'(4 * u), $urandom() | 32'h1);
        expect_reg(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), 0, $sformatf("%s, TENANT_ACT_LIMIT%0d", when, u));
        expect_reg(REG_TENANT_ACT_LIMIT0 + ACTIVE_OFFSET + 12'(4 * u), 0,
                   $sformatf("%s, active TENANT_ACT_LIMIT%0d", when, u));
        expect_reg(REG_TENANT_WITHHELD0 + 12'(4 * u), 0, $sformatf("%s, TENANT_WITHHELD%0d", when, u));
        expect_reg(REG_TENANT_SUM0 + 12'(4 * u), 0, $sformatf("%s, TENANT_SUM%0d", when, u));
      end
      reg_write(REG_TENANT_AT_LIMIT, ABSENT);
      reg_read(REG_TENANT_AT_LIMIT, data);
      reads++;
      if ((data & ABSENT) != 0 || (flags & ABSENT) != 0)
        fail($sformatf("%s, TENANT_AT_LIMIT reads 0x%02h and 0x%02h, absent tenants' bits set", when, flags, data));
      if ((flags & ~data & PRESENT) != 0)
        fail($sformatf("%s, a W1C of the absent tenants' bits took TENANT_AT_LIMIT from 0x%02h to 0x%02h", when, flags,
                       data));
    endtask

    virtual task body();
      bit [31:0] data;
      longint c;
      int limit = 12 + 4 * $urandom_range(2), sums = 0, waited = 0, entries = 0, code9 = 0, code9_held = 0;
      int folded_passed = 0, folded_withheld = 0, mapped = 0;

      if (NUM_TENANTS >= MAX_TENANTS) begin
        fail($sformatf("this test needs a build with fewer tenants than the map's %0d", MAX_TENANTS));
        return;
      end

      // Class k names tenant k % 8. Absent tenants get zero limits, which would be clamped and
      // flagged if they were present, and tenant 2 a limit above 4C, which must be.
      foreach (tenant_map[k]) tenant_map[k] = k % MAX_TENANTS;
      foreach (tenant_limit[u]) tenant_limit[u] = u < NUM_TENANTS ? ceiling_4w() : 0;
      tenant_limit[held] = limit;
      tenant_limit[2] = 'hFFFF;
      reg_write(REG_CLAMP_FLAGS1, 32'hFFFF_FFFF);
      reg_write(REG_CLAMP_COUNT, 32'h0);
      base_setup(starve);
      reg_write(REG_RAMP, {6'h0, 10'd1023, 16'(act_step)});
      reg_write(REG_MIN_SHARE, min_share);
      write_tenants();
      check_map(0, "shadow");
      reg_write(REG_MODE, 1 << MODE_TENANT);
      reg_commit();
      c = env.commit_cycle;

      // MAP, LIMITS AND CLAMP FLAGS
      check_map(ACTIVE_OFFSET, "active");
      for (int u = 0; u < NUM_TENANTS; u++)
        check_active_limit(u, u == 2 ? 4 * ceiling_c() : tenant_limit[u]);
      reg_read(REG_CLAMP_FLAGS1, data);
      if (data[CLF_TENANT_LIMIT0 - 32 +: MAX_TENANTS] !== 8'(1 << 2))
        fail($sformatf("CLAMP_FLAGS1 reads 0x%08h, expected of the tenant limits only flag %0d", data, CLF_TENANT_LIMIT0 + 2));
      expect_reg(REG_CLAMP_COUNT, regs.value[REG_CLAMP_COUNT], "CLAMP_COUNT after the commit");
      check_absent("before traffic");

      // ENABLES OF ABSENT TENANTS
      // They read 0, so the flags of the held tenant must not raise the cause
      reg_write(REG_TENANT_INT_ENABLE, ABSENT);
      expect_reg(REG_TENANT_INT_ENABLE, 0, "TENANT_INT_ENABLE after writing the absent tenants' bits");
      reg_write(REG_TENANT_AT_LIMIT, 32'hFF);
      reg_write(REG_INT_STATUS, 32'h1 << INT_TENANT_LIMIT);
      reg_write(REG_LOG_STATUS, 32'h1);

      start_watch();
      env.start_traffic();
      repeat (6) begin
        run_for(500 + $urandom_range(100));
        reg_read(REG_TENANT_SUM0 + 12'(4 * held), data);
        sums++;
        if (data !== 32'(watch.sum_after(held, watch.last_first)))
          fail($sformatf("TENANT_SUM%0d read in access cycle %0d returned %0d, the ports give %0d", held, watch.last_first,
                         data, watch.sum_after(held, watch.last_first)));
        check_absent("in traffic");
      end
      reg_read(REG_TENANT_AT_LIMIT, data);
      if (!data[held]) fail($sformatf("TENANT_AT_LIMIT reads 0x%02h, tenant %0d never reached its limit", data, held));
      reg_read(REG_INT_STATUS, data);
      reads++;
      if (data[INT_TENANT_LIMIT] !== 1'b0)
        fail("INT_STATUS.TENANT_LIMIT set with only the absent tenants' TENANT_INT_ENABLE bits written");

      // The enable of the held tenant raises the cause, which shows that the check above could fail
      reg_write(REG_TENANT_INT_ENABLE, ABSENT | (1 << held));
      expect_reg(REG_TENANT_INT_ENABLE, 1 << held, "TENANT_INT_ENABLE");
      reg_write(REG_INT_STATUS, 32'h1 << INT_TENANT_LIMIT);
      data = 0;
      while (!data[INT_TENANT_LIMIT] && waited < 4000) begin
        run_for(20);
        waited += 20;
        reg_read(REG_INT_STATUS, data);
      end
      if (!data[INT_TENANT_LIMIT]) fail($sformatf("no TENANT_LIMIT cause within %0d cycles of enabling tenant %0d", waited, held));
      reg_write(REG_TENANT_INT_ENABLE, 0);
      reg_write(REG_INT_STATUS, 32'h1 << INT_TENANT_LIMIT);
      env.drain_traffic();
      check_absent("after traffic");
      check_tenant_withheld();

      // EVENT LOG
      // Code 9 names a present tenant, with the window sum that reached its limit
      reg_read(REG_LOG_STATUS, data);
      entries = data[6:0];
      for (int i = 0; i < entries; i++) begin
        bit [31:0] hi;
        reg_write(REG_LOG_INDEX, i);
        reg_read(REG_LOG_DATA_HI, hi);
        if (hi[7:0] != 9) continue;
        code9++;
        if (hi[15:8] >= NUM_TENANTS) fail($sformatf("log entry %0d of code 9 names tenant %0d", i, hi[15:8]));
        else if (hi[31:16] < active(REG_TENANT_ACT_LIMIT0 + 12'(4 * hi[15:8]), 0, 16))
          fail($sformatf("log entry %0d of code 9 gives tenant %0d a sum of %0d, under its limit", i, hi[15:8], hi[31:16]));
        code9_held += hi[15:8] == held;
      end

      // CLASSES THAT NAME AN ABSENT TENANT
      // The model's tenant of every activate decided under the new map follows the low bits, and
      // those of the held tenant are both passed and withheld by its budget
      foreach (watch.log[i]) begin
        tq_tenant_decision r = watch.log[i];
        if (r.cycle < c + 4) continue;
        for (int s = 0; s < NUM_SUBCH; s++)
          for (int j = 0; j < NUM_CAND; j++) begin
            int k = int'(r.offer.req_class[s][j]);
            if (!r.act[s][j]) continue;
            mapped++;
            if (r.tenant[s][j] != tenant_of(k))
              fail($sformatf("decision %0d: activate of class %0d charged to tenant %0d, the map's low bits give %0d", r.cycle,
                             k, r.tenant[s][j], tenant_of(k)));
            if (tenant_map[k] < NUM_TENANTS || tenant_of(k) != held) continue;
            if (r.accepted[s][j]) folded_passed++;
            else if (r.res[s][j] == OUT_THROTTLE && (r.cause[s][j] & CAUSE_TENANT) != 0) folded_withheld++;
          end
      end
      $display("MEASURED %s seed=%0d held_tenant=%0d limit=%0d activates_checked=%0d of_classes_naming_tenant_%0d passed=%0d withheld=%0d tenant_withheld=%0d log_entries=%0d code9=%0d code9_held=%0d sum_reads=%0d register_reads=%0d cycles_to_cause=%0d",
               name, seed, held, limit, mapped, held + NUM_TENANTS, folded_passed, folded_withheld,
               env.model.n_tenant_withheld[held], entries, code9, code9_held, sums, reads, waited);
      if (folded_passed == 0 || folded_withheld == 0)
        fail($sformatf("activates of classes naming tenant %0d: %0d passed and %0d withheld by tenant %0d's budget, both must occur",
                       held + NUM_TENANTS, folded_passed, folded_withheld, held));
      if (code9_held == 0) fail($sformatf("no log entry of code 9 for tenant %0d", held));
      check_activity();
    endtask
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_tenant_zero_limit t1;
    test_tenant_mode_clear t2;
    test_tenant_remap t3;
    test_tenant_last_unit t4;
    test_tenant_split_demand t5;
    test_tenant_rank_limits t6;
    test_tenant_emergency t7;
    test_tenant_credit t8;
    test_tenant_starve t9;
    test_tenant_pwr_step t10;
    test_tenant_absent t11;
    test_tenant_pwr_windup t12;
    test_tenant_reserve_wait t13;
    case (name)
      "tenant_zero_limit": begin t1 = new(name, vif, avif, seed); return t1; end
      "tenant_mode_clear": begin t2 = new(name, vif, avif, seed); return t2; end
      "tenant_remap": begin t3 = new(name, vif, avif, seed); return t3; end
      "tenant_last_unit": begin t4 = new(name, vif, avif, seed); return t4; end
      "tenant_split_demand": begin t5 = new(name, vif, avif, seed); return t5; end
      "tenant_rank_limits": begin t6 = new(name, vif, avif, seed); return t6; end
      "tenant_emergency": begin t7 = new(name, vif, avif, seed); return t7; end
      "tenant_credit": begin t8 = new(name, vif, avif, seed); return t8; end
      "tenant_starve": begin t9 = new(name, vif, avif, seed); return t9; end
      "tenant_pwr_step": begin t10 = new(name, vif, avif, seed); return t10; end
      "tenant_absent": begin t11 = new(name, vif, avif, seed); return t11; end
      "tenant_pwr_windup": begin t12 = new(name, vif, avif, seed); return t12; end
      "tenant_reserve_wait": begin t13 = new(name, vif, avif, seed); return t13; end
      default: return null;
    endcase
  endfunction
endpackage
