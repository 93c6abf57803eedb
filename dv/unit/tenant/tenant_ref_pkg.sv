// Reference model of the tenant activate budgets, from their specification.
package tenant_ref_pkg;
  import tq_pkg::*;

  localparam int RESET_BUCKET_LEN = 64;
  localparam int HEAD_MAX = 4;

  // Configuration and inputs of one cycle as the model sees them
  typedef struct {
    bit mode;  // MODE.TENANT
    int bucket_len;
    int ramp_step;
    int map[NUM_REQ_CLASSES];
    int limit[NUM_TENANTS];  // TENANT_ACT_LIMIT
  } cfg_s;

  typedef struct {
    int acts[NUM_TENANTS];  // activates of each tenant on the issue bus
    bit bucket_end;
    bit commit;
    int demand[NUM_SUBCH][NUM_TENANTS];  // of the next offer, at most 2
    int lead;  // split priority
  } cycle_s;

  // Split of a headroom of at most 4 by the demand, the same rule as the channel split
  function automatic void split_headroom(int head, int demand[NUM_SUBCH], int lead,
                                         output int allow[NUM_SUBCH]);
    int other;
    int rest;
    other = 1 - lead;
    if (demand[0] + demand[1] <= head) allow[other] = demand[other];
    else if (demand[lead] >= head) allow[other] = 0;
    else allow[other] = head - demand[lead];
    rest = head - allow[other];
    allow[lead] = (rest > 2) ? 2 : rest;
  endfunction

  class tenant_ref;
    typedef int counts_t[NUM_TENANTS];

    counts_t buckets      [$];  // oldest first
    int      target       [NUM_TENANTS];  // registered target
    int      ramped       [NUM_TENANTS];  // limit before a class gain caps it
    int      map_last     [NUM_REQ_CLASSES];
    bit      commit_last;
    bit      at_last      [NUM_TENANTS];

    // Values in the next cycle
    int      allow        [  NUM_SUBCH] [NUM_TENANTS];
    int      sum          [NUM_TENANTS];
    bit      reached      [NUM_TENANTS];
    int      limit        [NUM_TENANTS];  // L_t of the cycle just stepped

    // Events seen, for the reach checks of the testbench
    int      restarts;  // class gains that lowered a limit
    int      unbound_cycles;
    int      bound_cycles;
    int      contests;  // tenant demand above a headroom of 1 to 3
    int      rises;
    int      falls;
    int      reached_count;
    int      head_seen    [HEAD_MAX+1];

    function new();
      restarts = 0;
      unbound_cycles = 0;
      bound_cycles = 0;
      contests = 0;
      rises = 0;
      falls = 0;
      reached_count = 0;
      head_seen = '{default: 0};
      reset();
    endfunction

    function void reset();
      counts_t empty;
      foreach (empty[u]) empty[u] = 0;
      buckets = {};
      buckets.push_back(empty);
      foreach (target[u]) begin
        target[u] = 4 * NUM_BUCKETS * RESET_BUCKET_LEN;
        ramped[u] = target[u];
        limit[u] = target[u];
        at_last[u] = 0;
        sum[u] = 0;
        reached[u] = 0;
        for (int s = 0; s < NUM_SUBCH; s++) allow[s][u] = 0;
      end
      foreach (map_last[c]) map_last[c] = 0;
      commit_last = 0;
    endfunction

    function void step(cycle_s in, cfg_s cfg);
      int ceiling;
      ceiling = 4 * NUM_BUCKETS * cfg.bucket_len;

      // The window closes the cycle: this cycle's activates, then a bucket end opens a new bucket
      foreach (in.acts[u]) buckets[$][u] += in.acts[u];
      if (in.bucket_end) begin
        counts_t empty;
        foreach (empty[u]) empty[u] = 0;
        buckets.push_back(empty);
        while (buckets.size() > NUM_BUCKETS) void'(buckets.pop_front());
      end

      for (int u = 0; u < NUM_TENANTS; u++) begin
        bit gained;
        bit unbound;
        bit at;
        int window;
        int head;
        int demand[NUM_SUBCH];
        int share[NUM_SUBCH];
        int next;

        // Limit in force: a class gained at the last commit caps it at the sum of the commit cycle
        gained = 0;
        foreach (cfg.map[c]) if (commit_last && cfg.map[c] == u && map_last[c] != u) gained = 1;
        limit[u] = ramped[u];
        if (cfg.mode && gained && sum[u] < ramped[u]) begin
          limit[u] = sum[u];
          restarts++;
        end

        window = 0;
        foreach (buckets[b]) window += buckets[b][u];

        // Permits of the next cycle
        head = limit[u] - window;
        head = (head < 0) ? 0 : (head > HEAD_MAX) ? HEAD_MAX : head;
        unbound = !cfg.mode && limit[u] >= ceiling;
        for (int s = 0; s < NUM_SUBCH; s++) demand[s] = in.demand[s][u];
        if (unbound) begin
          for (int s = 0; s < NUM_SUBCH; s++) allow[s][u] = 2;
          unbound_cycles++;
        end else begin
          split_headroom(head, demand, in.lead, share);
          for (int s = 0; s < NUM_SUBCH; s++) allow[s][u] = share[s];
          bound_cycles++;
          head_seen[head]++;
          if (head > 0 && head < 4 && demand[0] + demand[1] > head) contests++;
        end

        // At-limit pulse
        at = cfg.mode && window >= cfg.limit[u];
        reached[u] = at && !at_last[u];
        if (reached[u]) reached_count++;
        at_last[u] = at;
        sum[u] = window;

        // Ramp, then the target of this cycle is registered
        if (target[u] <= limit[u]) next = target[u];
        else if (in.bucket_end) next = (limit[u] + cfg.ramp_step < target[u]) ?
            limit[u] + cfg.ramp_step : target[u];
        else next = limit[u];
        if (next > limit[u]) rises++;
        if (next < limit[u]) falls++;
        ramped[u] = next;
        target[u] = cfg.mode ? cfg.limit[u] : ceiling;
      end
      map_last = cfg.map;
      commit_last = in.commit;
    endfunction
  endclass

endpackage
