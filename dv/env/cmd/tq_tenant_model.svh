// TENANT ACTIVATE BUDGETS (tq_tenant)
// What a test can use, through env.model (a tq_cmd_ref_model, one cycle behind the block):
//   env.model.tenant.sum[u], limit[u]   window sum S_u of the last closed cycle, ramped limit L_u
//   env.model.tenant.allow[s][u]        tenant permits in force for the next decision
//   env.model.tenant.unbound[u]         the permits of u are 2 (mode clear, ramp at 4W)
//   env.model.tenant.reached_at[u]      cycles with a tenant_if.reached pulse, for the statistics
//   env.model.n_tenant_withheld[u]      candidates of u withheld by the tenant budget (THROTTLE)
//   env.model.window_tenant(u, k, what) passes of u on the PHY in the window of bucket k; what is
//                                       TW_ALL, TW_SHARE (minimum share) or TW_FORCED
//   p.tenant[s][j], p.cause[s][j], p.share[s][j] on every tq_pred: tenant of a candidate, the
//                                       CAUSE_* bits of the throttles that refused it, and whether
//                                       its rank was under its minimum share
//   env.model.tenant.head[u], demand[s][u]  headroom and demand behind the permits in force, the
//                                       reservation of a flagged subchannel included
// A test sets the class mix with cfg.set_class_mix(weights) before the traffic starts, and
// tq_top_test::program_tenants(map, limits, mode) writes TENANT_MAP, the limits and MODE in one
// commit, whose sanitized set the model takes.

// THROTTLES THAT REFUSE A CANDIDATE
localparam int CAUSE_RANK = 1 << 0;
localparam int CAUSE_SUBCH = 1 << 1;
localparam int CAUSE_CHAN = 1 << 2;
localparam int CAUSE_TENANT = 1 << 3;
localparam int CAUSE_CREDIT = 1 << 4;  // energy credit, only known in runs steered by the block
localparam int CAUSE_EMER = 1 << 5;
localparam int CAUSE_BW = 1 << 6;  // read or write credit
localparam int CAUSE_STEER = 1 << 7;  // row-hammer steering
localparam int NUM_CAUSES = 8;

// PASSES OF A TENANT IN A WINDOW, BY CLASS
localparam int TW_ALL = 0;
localparam int TW_SHARE = 1;
localparam int TW_FORCED = 2;

function automatic string tq_cause_name(int cause);
  string t = "";
  string names[NUM_CAUSES] = '{"rank", "subch", "chan", "tenant", "credit", "emergency", "bandwidth", "steering"};
  for (int i = 0; i < NUM_CAUSES; i++) if (cause[i]) t = t == "" ? names[i] : {t, "+", names[i]};
  return t == "" ? "none" : t;
endfunction

// CHANNEL-WIDE SPLIT
// Share of each subchannel of a headroom h for the demands d, priority subchannel p
function automatic void tq_split(int h, int d[NUM_SUBCH], int p, output int share[NUM_SUBCH]);
  int o = 1 - p;
  if (d[0] + d[1] <= h) share[o] = d[o];
  else if (d[p] >= h) share[o] = 0;
  else share[o] = h - d[p];
  share[p] = h - share[o] < NUM_PASS ? h - share[o] : NUM_PASS;
endfunction

class tq_tenant_model;
  int count[NUM_TENANTS][NUM_BUCKETS];
  int sum[NUM_TENANTS];
  int limit[NUM_TENANTS];
  int target[NUM_TENANTS];

  // registered permits and what they were formed from, in force in the next cycle
  int allow[NUM_SUBCH][NUM_TENANTS];
  int head[NUM_TENANTS];
  int demand[NUM_SUBCH][NUM_TENANTS];
  bit unbound[NUM_TENANTS];

  // at-limit state and the reached pulses
  bit at_limit[NUM_TENANTS];
  bit reached[NUM_TENANTS];
  longint reached_at[NUM_TENANTS][$];

  // limit restarts on a gained class, and splits of a tenant headroom decided by priority
  longint restarts[NUM_TENANTS];
  longint priority_splits[NUM_TENANTS];

  // issue bus of the cycle
  int acts[NUM_TENANTS];

  function new();
    reset();
  endfunction

  static function int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  static function int ceiling(int bucket_len);
    return 4 * 16 * bucket_len;
  endfunction

  // Reset sets every limit to the channel ceiling of the reset window
  function void reset();
    foreach (count[u, k]) count[u][k] = 0;
    foreach (sum[u]) begin
      sum[u] = 0;
      limit[u] = ceiling(64);
      target[u] = limit[u];
      head[u] = 0;
      unbound[u] = 1'b0;
      at_limit[u] = 1'b0;
      reached[u] = 1'b0;
      acts[u] = 0;
    end
    foreach (allow[s, u]) begin
      allow[s][u] = 0;
      demand[s][u] = 0;
    end
  endfunction

  function void clear_counts();
    foreach (restarts[u]) begin
      restarts[u] = 0;
      priority_splits[u] = 0;
      reached_at[u].delete();
    end
  endfunction

  function void passed(int u);
    acts[u]++;
  endfunction

  // Some class maps to u in the new map and did not in the old one
  static function bit gains(tq_active_cfg old_cfg, tq_active_cfg new_cfg, int u);
    bit had = 1'b0, has = 1'b0;
    for (int k = 0; k < NUM_REQ_CLASSES; k++) begin
      had |= old_cfg.tenant_map[k] % NUM_TENANTS == u;
      has |= new_cfg.tenant_map[k] % NUM_TENANTS == u;
    end
    return has && !had;
  endfunction

  // End of cycle t: cfg is the active set of cycle t, demand the tap's of cycle t, first the
  // split priority after the flag update of cycle t, next the set a commit in cycle t makes active
  // (null without one)
  function void end_cycle(longint t, tq_active_cfg cfg, int bucket, bit bucket_end,
                          int demand_now[NUM_SUBCH][NUM_TENANTS], int first, tq_active_cfg next);
    bit tenant_mode = cfg.mode[MODE_TENANT];
    int w4 = ceiling(cfg.bucket_len);

    // window sums, this cycle's activates in
    foreach (sum[u]) begin
      count[u][bucket] += acts[u];
      if (bucket_end) count[u][(bucket + 1) % NUM_BUCKETS] = 0;
      sum[u] = 0;
      for (int k = 0; k < NUM_BUCKETS; k++) sum[u] += count[u][k];
      acts[u] = 0;
    end

    // reached pulse in t + 1 for a tenant at its limit in t and not in t - 1
    foreach (sum[u]) begin
      bit hit = tenant_mode && sum[u] >= cfg.tenant_limit[u];
      reached[u] = hit && !at_limit[u];
      if (reached[u]) reached_at[u].push_back(t + 1);
      at_limit[u] = hit;
    end

    // permits from L(t) and S(t)
    foreach (sum[u]) begin
      int d[NUM_SUBCH], share[NUM_SUBCH];
      int h = limit[u] - sum[u];
      if (h < 0) h = 0;
      if (h > 2 * NUM_PASS) h = 2 * NUM_PASS;
      head[u] = h;
      unbound[u] = !tenant_mode && limit[u] >= w4;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        d[s] = demand_now[s][u];
        demand[s][u] = d[s];
      end
      tq_split(h, d, first, share);
      if (!unbound[u] && d[0] + d[1] > h && d[0] > 0 && d[1] > 0) priority_splits[u]++;
      for (int s = 0; s < NUM_SUBCH; s++) allow[s][u] = unbound[u] ? NUM_PASS : share[s];
    end

    // ramped limits, then the target of the next cycle
    foreach (limit[u]) begin
      int v;
      if (target[u] <= limit[u]) v = target[u];
      else if (bucket_end) v = min2(target[u], limit[u] + cfg.ramp_act);
      else v = limit[u];
      v = min2(v, w4);
      if (next != null && next.mode[MODE_TENANT] && gains(cfg, next, u)) begin
        if (sum[u] < v) v = sum[u];
        restarts[u]++;
      end
      limit[u] = v;
      target[u] = tenant_mode ? min2(cfg.tenant_limit[u], w4) : w4;
    end
  endfunction
endclass
