package tq_tenant_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;

  // TENANT TESTS
  // Shared set-up: a class map, a class mix that gives each tenant its share of the requests, and
  // the tenant windows counted on the PHY
  class tq_tenant_test extends tq_thr_test;
    int map[NUM_REQ_CLASSES];
    int weight[NUM_REQ_CLASSES];
    int limit[MAX_TENANTS];
    int active_limit[NUM_TENANTS];
    bit held[NUM_TENANTS];  // tenants meant to run into their limits
    int min_head[NUM_TENANTS];
    longint watched;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
      foreach (map[k]) map[k] = k % NUM_TENANTS;
      foreach (limit[u]) limit[u] = 4096;
      foreach (held[u]) held[u] = 1'b0;
    endfunction

    // Classes dealt to the tenants in a shuffled order, two per tenant in the full build
    function void deal_classes();
      int order[NUM_REQ_CLASSES];
      foreach (order[k]) order[k] = k;
      order.shuffle();
      foreach (order[i]) map[order[i]] = i % NUM_TENANTS;
    endfunction

    // Requests of tenant u weighted by tenant_weight[u]
    function void mix(int tenant_weight[NUM_TENANTS]);
      foreach (weight[k]) weight[k] = tenant_weight[map[k]];
      cfg.set_class_mix(weight);
    endfunction

    // The map goes in with the tenant mode clear, so no tenant gains a class under the mode and
    // restarts its limit at its window sum; the mode follows in a second commit
    task commit_tenants(bit [NUM_MODES-1:0] mode);
      program_tenants(map, limit, mode & ~(NUM_MODES'(1) << MODE_TENANT));
      reg_write(REG_MODE, 32'(mode));
      reg_commit();
      foreach (active_limit[u]) active_limit[u] = active(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), 0, 16);
      $display("INFO %s seed=%0d MODE=%h map=%p limits=%p weights=%p", name, seed, mode, map, active_limit, weight);
    endtask

    // Smallest tenant headroom behind the permits, over every cycle the watch runs
    task watch_heads();
      foreach (min_head[u]) min_head[u] = 2 * NUM_PASS;
      forever begin
        @(env.tick);
        watched++;
        foreach (min_head[u]) if (env.model.tenant.head[u] < min_head[u]) min_head[u] = env.model.tenant.head[u];
      end
    endtask

    // Every window ending with buckets first..last: the passes of each tenant on the PHY at most
    // its limit plus its minimum-share and forced passes. The worst margin is the least room left
    // under that bound.
    function void window_check(string label, longint first, longint last, output int most[NUM_TENANTS],
                               output int margin[NUM_TENANTS]);
      int least[NUM_TENANTS], most_m[NUM_TENANTS], most_f[NUM_TENANTS];
      int windows = 0;
      foreach (most[u]) begin
        most[u] = 0;
        least[u] = 1 << 30;
        margin[u] = 1 << 30;
        most_m[u] = 0;
        most_f[u] = 0;
      end
      for (longint k = first; k <= last; k++) begin
        windows++;
        for (int u = 0; u < NUM_TENANTS; u++) begin
          int n = env.model.window_tenant(u, k);
          int m = env.model.window_tenant(u, k, TW_SHARE), f = env.model.window_tenant(u, k, TW_FORCED);
          int room = active_limit[u] + m + f - n;
          if (n > most[u]) most[u] = n;
          if (n < least[u]) least[u] = n;
          if (m > most_m[u]) most_m[u] = m;
          if (f > most_f[u]) most_f[u] = f;
          if (room < margin[u]) margin[u] = room;
          if (room < 0)
            fail($sformatf("%s tenant %0d: %0d activates in the window of bucket %0d, bound L + M + F = %0d + %0d + %0d",
                           label, u, n, k, active_limit[u], m, f));
        end
      end
      for (int u = 0; u < NUM_TENANTS; u++)
        $display("MEASURED %s seed=%0d %s tenant=%0d held=%0d limit=%0d windows=%0d passes_per_window=%0d..%0d most_share=%0d most_forced=%0d worst_margin=%0d withheld=%0d forced_over_tenant=%0d",
                 name, seed, label, u, held[u], active_limit[u], windows, least[u], most[u], most_m[u], most_f[u],
                 margin[u], env.model.n_tenant_withheld[u], env.model.n_tenant_forced[u]);
      if (windows == 0) fail($sformatf("%s: no whole window to measure", label));
    endfunction

    // Windows are measured from a whole window after the first activate reaches the PHY
    task wait_first_act();
      while (!env.stop && env.dram.count[0][CLS_ACT] + env.dram.count[1][CLS_ACT] == 0) env.wait_cycles(1);
    endtask

    function void tenant_summary();
      $display("MEASURED %s seed=%0d causes rank=%0d subch=%0d chan=%0d tenant=%0d credit=%0d emergency=%0d bandwidth=%0d split_errors=%0d",
               name, seed, env.model.cause_count[0], env.model.cause_count[1], env.model.cause_count[2],
               env.model.cause_count[3], env.model.cause_count[4], env.model.cause_count[5],
               env.model.cause_count[6], env.model.split_errors);
      if (env.model.split_errors != 0)
        fail($sformatf("%0d tenant withholds with the tenant's demand within its headroom", env.model.split_errors));
    endfunction
  endclass

  // TENANT_WINDOW: one tenant far over its budget and the others under it. Over every rolling
  // window each tenant's activates on the PHY stay within its limit plus its minimum-share and
  // forced passes. Seed 2 adds a short starvation bound and seed 3 a larger minimum share, so the
  // forced and minimum-share terms are not empty.
  class test_tenant_window extends tq_tenant_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      int tw[NUM_TENANTS];
      super.configure();
      deal_classes();
      foreach (tw[u]) tw[u] = 1;
      tw[0] = 6;
      mix(tw);
      held[0] = 1'b1;
    endfunction

    virtual task body();
      int c, share = seed % 3 == 0 ? 4 : 1;
      int most[NUM_TENANTS], margin[NUM_TENANTS];
      longint first, last;
      base_setup(seed % 3 == 2 ? 256 : 16'hFFFF);
      c = ceiling_c();
      set_all_limits(c, 2 * c, 4 * c, share);
      limit[0] = $urandom_range(48, 24);
      for (int u = 1; u < MAX_TENANTS; u++) limit[u] = $urandom_range(4 * c, c);
      commit_tenants(1 << MODE_TENANT);
      env.starve_bound = active(REG_STARVE_BOUND, 0, 16);
      env.start_traffic();
      fork
        watch_heads();
      join_none
      wait_first_act();
      first = bucket_now() + NUM_BUCKETS + 1;
      run_for(14000);
      last = bucket_now() - 1;
      env.drain_traffic();
      window_check("window", first, last, most, margin);
      tenant_summary();

      // the held tenant reaches its limit and is withheld, the others never are
      if (margin[0] > NUM_PASS * NUM_SUBCH)
        fail($sformatf("tenant 0 stayed %0d under its limit %0d in every window, so it never bound", margin[0],
                       active_limit[0]));
      if (env.model.n_tenant_withheld[0] == 0) fail("tenant 0 was never withheld by its budget");
      for (int u = 1; u < NUM_TENANTS; u++)
        if (env.model.n_tenant_withheld[u] + env.model.n_tenant_forced[u] != 0)
          fail($sformatf("tenant %0d, under its budget, was withheld %0d times by it", u,
                         env.model.n_tenant_withheld[u] + env.model.n_tenant_forced[u]));
      if (seed % 3 == 2 && env.model.n_tenant_forced[0] == 0) fail("no activate of tenant 0 was forced");
    endtask
  endclass

  // TENANT_ISOLATION: tenants held at their budgets beside tenants under theirs. A tenant under
  // its budget is never withheld by a tenant budget, whatever the held tenants do on the same
  // ranks and banks; only a bank hold behind another tenant's withheld activate may delay it.
  class test_tenant_isolation extends tq_tenant_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      int tw[NUM_TENANTS];
      super.configure();
      deal_classes();
      foreach (tw[u]) begin
        held[u] = u % 2 == seed % 2;
        tw[u] = held[u] ? 3 : 1;
      end
      mix(tw);
    endfunction

    virtual task body();
      int c;
      int most[NUM_TENANTS], margin[NUM_TENANTS];
      longint first, last;
      base_setup();
      c = ceiling_c();
      set_all_limits(c, 2 * c, 4 * c, 1);
      for (int u = 0; u < MAX_TENANTS; u++)
        limit[u] = u < NUM_TENANTS && held[u] ? $urandom_range(24, 8) : 4 * c;
      commit_tenants(1 << MODE_TENANT);
      env.start_traffic();
      fork
        watch_heads();
      join_none
      wait_first_act();
      first = bucket_now() + NUM_BUCKETS + 1;
      run_for(12000);
      last = bucket_now() - 1;
      env.drain_traffic();
      window_check("isolation", first, last, most, margin);
      tenant_summary();
      for (int u = 0; u < NUM_TENANTS; u++) begin
        $display("MEASURED %s seed=%0d tenant=%0d held=%0d least_headroom=%0d late=%0d",
                 name, seed, u, held[u], min_head[u], env.sb.tenant_late[u]);
        if (held[u] && env.model.n_tenant_withheld[u] == 0)
          fail($sformatf("held tenant %0d was never withheld by its budget", u));
        if (!held[u] && env.model.n_tenant_withheld[u] + env.model.n_tenant_forced[u] != 0)
          fail($sformatf("tenant %0d, under its budget, was withheld %0d times by the tenant budget", u,
                         env.model.n_tenant_withheld[u] + env.model.n_tenant_forced[u]));
        if (!held[u] && min_head[u] < NUM_PASS * NUM_SUBCH)
          fail($sformatf("tenant %0d came within %0d of its limit, so it was not under its budget", u, min_head[u]));
      end
      if (watched == 0) fail("the tenant headroom was never watched");
    endtask
  endclass

  // TENANT_PATH_RANDOM: path_random with classes and the tenant mode on, every tenant limit above
  // what the traffic can reach; not one command is delayed and no tenant budget withholds
  class test_tenant_path_random extends test_path_random;
    int map[NUM_REQ_CLASSES];
    int limit[MAX_TENANTS];

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    // Traffic of the mixes of path_random stays under 2 activates a cycle, so a limit of 2W is
    // above what one tenant can reach in a window
    virtual function void configure();
      int weight[NUM_REQ_CLASSES];
      super.configure();
      foreach (map[k]) map[k] = $urandom_range(NUM_TENANTS - 1);
      foreach (weight[k]) weight[k] = $urandom_range(8, 0);
      weight[$urandom_range(NUM_REQ_CLASSES - 1)] = 8;
      cfg.set_class_mix(weight);
      // Thermal stays off: with no temperature source its SAFE_STEP limits bind
      mode = (1 << MODE_TENANT) | 5'($urandom_range(7));
    endfunction

    virtual task body();
      longint thr;
      int w = 16 * 64, c;
      c = tq_reg_model::ceiling(64, 32);
      foreach (limit[u]) limit[u] = $urandom_range(4 * c, 2 * w);
      $display("INFO %s MODE=%h", name, mode);
      pin_budget('hFFFF);
      write_tenants(map, limit);
      program_mode(mode);
      env.run_traffic(cfg.traffic_cycles);
      thr = env.model.cause_count[3];
      for (int u = 0; u < NUM_TENANTS; u++) begin
        int most = 0;
        for (longint k = NUM_BUCKETS; k < env.model.tb.bucket; k++)
          if (env.model.window_tenant(u, k) > most) most = env.model.window_tenant(u, k);
        $display("MEASURED %s seed=%0d tenant=%0d limit=%0d most_per_window=%0d", name, seed, u,
                 regs.value[REG_TENANT_ACT_LIMIT0 + ACTIVE_OFFSET + 12'(4 * u)], most);
      end
      $display("MEASURED %s seed=%0d mode=%h delayed=%0d tenant_withholds=%0d throttled_by_model=%0d passes=%0d",
               name, seed, mode, env.sb.delayed, thr, env.sb.throttled, env.e2e.accepted);
      if (env.sb.delayed != 0) fail($sformatf("%0d commands delayed with the tenant limits above demand", env.sb.delayed));
      if (thr != 0) fail($sformatf("the model withheld %0d activates on a tenant budget above demand", thr));
      if (env.model.split_errors != 0) fail("tenant withholds with the demand within the headroom");
    endtask
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_tenant_window t1;
    test_tenant_isolation t2;
    test_tenant_path_random t3;
    case (name)
      "tenant_window": begin t1 = new(name, vif, avif, seed); return t1; end
      "tenant_isolation": begin t2 = new(name, vif, avif, seed); return t2; end
      "tenant_path_random": begin t3 = new(name, vif, avif, seed); return t3; end
      default: return null;
    endcase
  endfunction
endpackage
