typedef struct {
  int code;
  int arg;
  int value;
  longint cycle;  // cycle the event is expected at the statistics unit
  int source;     // the log's pending-event source that carries it
} tq_log_event_t;

// STATISTICS REFERENCE AND PORT MONITOR
// Runs beside the command environment. Gate outcomes are taken from the reference model: they are
// formed at the rising edge before the model's own step, from the same state, and kept only when
// that step decided the same offer.
class tq_stats_monitor;
  localparam int C_THROTTLED = 0;
  localparam int C_FORCED = 1;
  localparam int C_UNRECOGNIZED = 2;
  localparam int C_FALLBACK = 3;
  localparam int C_EMERGENCY = 4;
  localparam int C_WITHHELD = 5;
  localparam int WITHHELD_PER_KIND = NUM_SUBCH * tq_reg_model::RANK_SLOTS;
  localparam int C_PT = C_WITHHELD + NUM_KINDS * WITHHELD_PER_KIND;
  localparam int C_TT = C_PT + NUM_REJECT;
  localparam int C_TENANT = C_TT + NUM_REJECT;
  localparam int NUM_COUNTERS = C_TENANT + MAX_TENANTS;

  tq_cmd_env env;
  virtual tq_cmd_if vif;
  virtual tq_apb_if avif;
  int errors;
  int max_report = 20;

  // COUNTER MODEL
  bit [31:0] base[NUM_COUNTERS];
  longint base_cycle[NUM_COUNTERS];
  int events[NUM_COUNTERS][longint];
  longint wraps[NUM_COUNTERS][$];
  longint total[NUM_COUNTERS];

  // GATE OUTCOMES
  outcome_e pre_res[NUM_SUBCH][NUM_CAND];
  int pre_cause[NUM_SUBCH][NUM_CAND];
  int pre_tenant[NUM_SUBCH][NUM_CAND];
  int pre_offer_n;
  longint pre_cycle = -1;
  longint decisions, outcome_mismatches, port_leaveouts;

  // PORT OBSERVATIONS
  longint cycle;
  longint release_cycle;
  bit rst_prev = 1'b1;
  bit irq_prev;
  longint irq_rises[$];
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] urgent_prev;
  longint urgent_rises[$];
  tq_log_event_t log_expected[$];
  longint cause_at[NUM_INT][$];  // expected INT_STATUS set cycles by cause

  // TENANT FLAGS
  // Window sums as TENANT_SUM shows them, by access cycle, and the cycles in which a reached pulse
  // sets each TENANT_AT_LIMIT flag
  bit [MAX_TENANTS-1:0] tenant_enable;
  int tenant_sum[longint][NUM_TENANTS];
  longint flag_at[NUM_TENANTS][$];
  longint reached;

  // APB ACCESS
  bit access_open;
  longint access_first, last_first;

  function new(tq_cmd_env env, virtual tq_cmd_if vif, virtual tq_apb_if avif);
    this.env = env;
    this.vif = vif;
    this.avif = avif;
    clear_counters(-1);
    urgent_prev = '0;
  endfunction

  function void err(string msg);
    errors++;
    if (errors <= max_report) $display("STATS ERROR cycle=%0d: %s", cycle, msg);
  endfunction

  static function bit [11:0] address(int i);
    if (i < C_WITHHELD) return REG_THROTTLED_CYCLES + 12'(4 * i);
    if (i < C_PT) return REG_WITHHELD0 + 12'(4 * (i - C_WITHHELD));
    if (i < C_TT) return REG_PT_REJECT0 + 12'(4 * (i - C_PT));
    if (i < C_TENANT) return REG_TT_REJECT0 + 12'(4 * (i - C_TT));
    return REG_TENANT_WITHHELD0 + 12'(4 * (i - C_TENANT));
  endfunction

  static function string counter_name(int i);
    string reasons[5] = '{"status", "range", "slew", "stuck", "stale"};
    string singles[5] = '{"THROTTLED_CYCLES", "FORCED_PASSES", "UNRECOGNIZED", "FALLBACK_EVENTS",
                          "EMERGENCY_EVENTS"};
    if (i < C_WITHHELD) return singles[i];
    if (i < C_PT) return $sformatf("WITHHELD%0d", i - C_WITHHELD);
    if (i < C_TT) return $sformatf("PT_REJECT%0d(%s)", i - C_PT, reasons[i - C_PT]);
    if (i < C_TENANT) return $sformatf("TT_REJECT%0d(%s)", i - C_TT, reasons[i - C_TT]);
    return $sformatf("TENANT_WITHHELD%0d", i - C_TENANT);
  endfunction

  function void clear_counters(longint c);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      base[i] = 0;
      base_cycle[i] = c;
      events[i].delete();
    end
  endfunction

  function void add(int i, longint c, int n = 1);
    if (n == 0) return;
    if (c <= base_cycle[i])
      err($sformatf("%s event of cycle %0d recorded after a read or load of cycle %0d", counter_name(i), c,
                    base_cycle[i]));
    if (!events[i].exists(c)) events[i][c] = 0;
    events[i][c] += n;
    total[i] += n;
  endfunction

  // Folds every event up to cycle a into the base and returns the count
  function bit [31:0] value_at(int i, longint a);
    longint done[$];
    if (a < base_cycle[i]) begin
      err($sformatf("%s asked for cycle %0d before its last load in cycle %0d", counter_name(i), a,
                    base_cycle[i]));
      return base[i];
    end
    foreach (events[i][c]) begin
      if (c > a) break;
      if (c > base_cycle[i]) begin
        bit [32:0] sum = {1'b0, base[i]} + 33'(events[i][c]);
        if (sum[32]) wraps[i].push_back(c);
        base[i] = sum[31:0];
      end
      done.push_back(c);
    end
    foreach (done[k]) events[i].delete(done[k]);
    base_cycle[i] = a;
    return base[i];
  endfunction

  // A WITHHELD counter of a rank slot, or a TENANT_WITHHELD counter of a tenant, with no rank or
  // tenant in this build, which reads zero and ignores writes
  static function bit absent(int i);
    if (i >= C_TENANT) return i - C_TENANT >= NUM_TENANTS;
    return tq_reg_model::absent(address(i));
  endfunction

  // A write in access cycle a loads at the end of a + 1 with that cycle's events
  function void load(int i, longint a, bit [31:0] data, bit [3:0] strb);
    bit [31:0] mask = absent(i) ? 32'h0 : tq_reg_model::strobe_mask(strb);
    bit [31:0] now = value_at(i, a);
    base[i] = (now & ~mask) | (data & mask);
    base_cycle[i] = a;
    void'(value_at(i, a + 1));
  endfunction

  function int events_in(int i, longint c);
    return events[i].exists(c) ? events[i][c] : 0;
  endfunction

  // The code and argument name the source of an event, except for forced passes: each PHY lane
  // is a source of its own, so the caller gives the lane (2s + l).
  function void expect_log(int code, int arg, int value, longint c, int lane = -1);
    tq_log_event_t e;
    e.code = code;
    e.arg = arg;
    e.value = value;
    e.cycle = c;
    e.source = lane < 0 ? 256 * code + arg : 256 * code + 128 + lane;
    log_expected.push_back(e);
  endfunction

  function void expect_cause(int cause, longint c);
    cause_at[cause].push_back(c);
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

  // OUTCOMES OF THE DECISION THE NEXT STEP WILL FORM
  function void predict();
    longint c = env.cycle;
    int saved;
    tq_offer o;
    pre_cycle = -1;
    if (!env.model.offers.exists(c - LATENCY)) return;
    o = env.model.offers[c - LATENCY];
    saved = env.model.offer_n;
    env.model.fill_permits();
    env.model.offer_n = saved + 1;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      outcome_e res[NUM_CAND];
      bit renewed[NUM_CAND];
      env.model.decide(s, o, 1'b1, res, renewed);
      foreach (res[j]) begin
        pre_res[s][j] = res[j];
        pre_cause[s][j] = env.model.cause_of[j];
        pre_tenant[s][j] = env.model.tenant_of[j];
      end
    end
    env.model.offer_n = saved;
    pre_offer_n = saved + 1;
    pre_cycle = c;
  endfunction

  function void observe();
    bit rst;
    cycle = env.cycle - 1;
    rst = !env.low.exists(cycle);

    // RESET
    if (!rst) begin
      clear_counters(cycle);
      urgent_prev = '0;
      access_open = 1'b0;
      log_expected.delete();
      urgent_rises.delete();
      foreach (cause_at[k]) cause_at[k].delete();
      foreach (flag_at[u]) flag_at[u].delete();
      tenant_enable = '0;
    end else if (!rst_prev) release_cycle = cycle;
    rst_prev = rst;

    // GATE EVENTS OF DECISION cycle - 1
    if (rst && pre_cycle == cycle && env.model.offer_n == pre_offer_n && env.offers.exists(cycle - LATENCY))
      record(cycle - 1, env.offers[cycle - LATENCY]);
    if (rst) begin
      int unknown = 0;
      for (int s = 0; s < NUM_SUBCH; s++)
        for (int i = 0; i < NUM_PASS; i++)
          if (vif.phy_valid[s][i] === 1'b1 && tq_decode(vif.phy_ca0[s][i]) == CLS_UNKNOWN) unknown++;
      add(C_UNRECOGNIZED, cycle - 1, unknown);
    end

    // TENANT PULSES
    // The model closed cycle - 1 in this step, so a pulse it raised is in this cycle, and its sum
    // is the one tenant_if.sum shows now
    if (rst) begin
      tenant_sum.delete(cycle - 65);
      foreach (env.model.tenant.sum[u]) tenant_sum[cycle - 1][u] = env.model.tenant.sum[u];
      foreach (env.model.tenant.reached[u])
        if (env.model.tenant.reached[u]) begin
          reached++;
          expect_log(9, u, env.model.tenant.sum[u], cycle);
          flag_at[u].push_back(cycle + 2);
          if (tenant_enable[u]) expect_cause(INT_TENANT_LIMIT, cycle + 2);
        end
    end

    // URGENT FLAGS AND IRQ
    for (int s = 0; s < NUM_SUBCH; s++)
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (rst && vif.hint_urgent[s][r] === 1'b1 && !urgent_prev[s][r]) begin
          // The ports are sampled before rst_n is raised for the release cycle, so the reset state
          // that the hints show from that cycle on is seen one step late.
          longint rise = (cycle == release_cycle + 1) ? release_cycle : cycle;
          expect_log(5, tq_reg_model::rank_slot(s, r), 1, rise);
          expect_cause(INT_REF_URGENT, rise + 2);
          urgent_rises.push_back(rise);
        end
        urgent_prev[s][r] = vif.hint_urgent[s][r] === 1'b1;
      end
    if (vif.irq === 1'b1 && !irq_prev) irq_rises.push_back(cycle);
    irq_prev = vif.irq === 1'b1;

    // FIRST ACCESS CYCLE
    if (avif.psel === 1'b1 && avif.penable === 1'b1 && !access_open) begin
      access_open = 1'b1;
      access_first = cycle;
    end
    if (access_open && avif.pready === 1'b1) begin
      access_open = 1'b0;
      last_first = access_first;
    end
  endfunction

  function void record(longint d, tq_offer o);
    bit any = 1'b0;
    decisions++;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      bit withheld[NUM_KINDS][NUM_RANKS];
      int lane = 0;  // passes take the PHY lanes in offer order
      foreach (withheld[k, r]) withheld[k][r] = 1'b0;
      for (int j = 0; j < NUM_CAND; j++) begin
        outcome_e res = pre_res[s][j];
        bit accepted = vif.sched_accept[s][j] === 1'b1;
        cmd_class_e cls;
        int rank, kind;
        if (res == OUT_NONE) continue;
        cls = tq_decode(o.ca0[s][j]);
        rank = int'(o.cs[s][j]);
        kind = cls == CLS_ACT ? 0 : cls == CLS_RD ? 1 : 2;
        if (accepted != (res inside {OUT_PASS, OUT_PASS_FORCED})) begin
          if (env.cfg.exact) begin
            outcome_mismatches++;
            err($sformatf("decision %0d sub %0d candidate %0d: model outcome %s, accept %0d", d, s, j,
                          tq_out_name(res), accepted));
          end
          res = accepted ? OUT_PASS : OUT_THROTTLE;
        end
        if (!accepted) port_leaveouts++;
        else lane++;
        if (res == OUT_THROTTLE) begin
          withheld[kind][rank] = 1'b1;
          any = 1'b1;
          if (cls == CLS_ACT && (pre_cause[s][j] & CAUSE_TENANT) != 0) add(C_TENANT + pre_tenant[s][j], d);
        end
        if (res == OUT_PASS_FORCED) begin
          add(C_FORCED, d);
          expect_log(6, tq_reg_model::rank_slot(s, rank), int'(cls), d, NUM_PASS * s + lane - 1);
          expect_cause(INT_STARVE, d + 2);
        end
      end
      foreach (withheld[k, r]) begin
        int i = C_WITHHELD + WITHHELD_PER_KIND * k + tq_reg_model::rank_slot(s, r);
        if (withheld[k][r]) add(i, d);
      end
    end
    if (any) add(C_THROTTLED, d);
  endfunction
endclass
