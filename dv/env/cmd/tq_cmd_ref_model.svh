// THROTTLE AND LEGALITY PERMITS OF ONE SUBCHANNEL
// The top of this build holds every permit open, which is what open_all() gives.
class tq_permits;
  bit min_share_ok[NUM_RANKS];
  bit rank_ok[NUM_RANKS];
  int subch_allow, chan_allow;
  int tenant_allow[NUM_TENANTS];
  int rd_allow, wr_allow;
  bit emergency;
  bit emer_rank_ok[NUM_RANKS];
  int emer_rd_allow, emer_wr_allow;
  bit urgent[NUM_RANKS];                 // reads and writes exempt
  bit raa_block[NUM_RANKS][NUM_BANKS];   // bank at RAAMMT
  bit hot[NUM_RANKS][NUM_BANKS];         // hot mask in force
  bit rh_permit[NUM_RANKS];              // steering permit

  function new();
    open_all();
  endfunction

  function void open_all();
    foreach (rank_ok[r]) begin
      min_share_ok[r] = 1'b1;
      rank_ok[r] = 1'b1;
      emer_rank_ok[r] = 1'b1;
      urgent[r] = 1'b0;
      rh_permit[r] = 1'b1;
    end
    foreach (raa_block[r, b]) begin
      raa_block[r][b] = 1'b0;
      hot[r][b] = 1'b0;
    end
    foreach (tenant_allow[u]) tenant_allow[u] = NUM_PASS;
    subch_allow = NUM_PASS;
    chan_allow = NUM_PASS;
    rd_allow = NUM_PASS;
    wr_allow = NUM_PASS;
    emer_rd_allow = NUM_PASS;
    emer_wr_allow = NUM_PASS;
    emergency = 1'b0;
  endfunction

  // CAUSE_* bits of the throttles that refuse the n-th activate, read or write of the offer, the
  // m-th activate of its tenant; none under the minimum share but emergency. Steering needs the
  // bank of an activate.
  function int refusals(cmd_class_e cls, int rank, int n, int tenant = 0, int m = 1, int bank = -1);
    int cause = 0;
    case (cls)
      CLS_ACT: begin
        if (!min_share_ok[rank]) begin
          if (!rank_ok[rank]) cause |= CAUSE_RANK;
          if (subch_allow < n) cause |= CAUSE_SUBCH;
          if (chan_allow < n) cause |= CAUSE_CHAN;
          if (tenant_allow[tenant] < m) cause |= CAUSE_TENANT;
          if (bank >= 0 && hot[rank][bank] && !rh_permit[rank]) cause |= CAUSE_STEER;
        end
        if (emergency && !emer_rank_ok[rank]) cause |= CAUSE_EMER;
      end
      CLS_RD: begin
        if (rd_allow < n) cause |= CAUSE_BW;
        if (emergency && emer_rd_allow < n) cause |= CAUSE_EMER;
      end
      CLS_WR: begin
        if (wr_allow < n) cause |= CAUSE_BW;
        if (emergency && emer_wr_allow < n) cause |= CAUSE_EMER;
      end
      default: ;
    endcase
    return cause;
  endfunction

  function bit permits(cmd_class_e cls, int rank, int n, int tenant = 0, int m = 1, int bank = -1);
    return refusals(cls, rank, n, tenant, m, bank) == 0;
  endfunction
endclass

// PREDICTION FOR ONE OUTPUT CYCLE
class tq_pred;
  longint offer_cycle;
  int offer_n;             // 0 when the offer was made in reset
  bit lost;                // zeroed by a reset that followed the offer
  tq_outputs out = new();
  outcome_e outcome[NUM_SUBCH][NUM_CAND];
  bit free_pass[NUM_SUBCH][NUM_CAND];  // passed with every throttle removed
  bit hold_renewed[NUM_SUBCH][NUM_CAND];
  bit binding[NUM_SUBCH];              // a throttle withheld or the guard forced a candidate
  int tenant[NUM_SUBCH][NUM_CAND];
  int cause[NUM_SUBCH][NUM_CAND];      // CAUSE_* bits, for THROTTLE and PASS_FORCED
  bit share[NUM_SUBCH][NUM_CAND];      // an activate whose rank was under its minimum share
  bit hot[NUM_SUBCH][NUM_CAND];        // an activate to a bank hot in the decision cycle

  function new();
    out.clear();
    foreach (outcome[s, j]) begin
      outcome[s][j] = OUT_NONE;
      free_pass[s][j] = 1'b0;
      hold_renewed[s][j] = 1'b0;
      tenant[s][j] = 0;
      cause[s][j] = 0;
      share[s][j] = 1'b0;
      hot[s][j] = 1'b0;
    end
    foreach (binding[s]) binding[s] = 1'b0;
  endfunction

  function bit seen();
    return offer_n > 0 && !lost;
  endfunction
endclass

// REFERENCE MODEL OF THE COMMAND PATH
// The model runs one cycle behind the block. The decision of cycle d is formed in the step of
// cycle d + 1, after that step has seen irq_o, so a commit found through COMMIT_DONE can still act
// on the cycle it completed in.
class tq_cmd_ref_model;
  tq_active_cfg cfg = new();           // on the active registers in the current cycle
  tq_active_cfg commits[longint];      // replaces cfg after the keyed cycle
  tq_timebase_model tb = new();
  tq_budget_model budget = new();
  tq_cas_model cas = new();
  tq_limit_model limit = new();
  tq_ref_guard_model refg = new();
  tq_tenant_model tenant = new();
  tq_rh_model rh = new();
  tq_rh_cov rh_cov;  // sampled when a test sets it

  // units the top still holds at their idle values
  bit budget_idle, cas_idle, ref_idle;

  // with exact off the block's own accepts steer the model state, and only the checks that do not
  // depend on throttle decisions stay on
  bit exact = 1'b1;

  // With credit_only set (and exact off) the energy credit of the power cap is the one permit the
  // model does not know. A candidate that the model finds eligible and the block leaves out was
  // then left out by the credit, and the leave-outs the credit may not make are counted as errors,
  // as are passes the model cannot explain.
  bit credit_only;
  longint credit_left[NUM_SUBCH][3];   // leave-outs put down to the credit, by kind
  longint credit_errors, pass_errors;
  longint expired_checked;             // throttled candidates to an expired bank, eligible otherwise
  longint share_passes;                // activates passed with min_share_ok set

  tq_permits perm[NUM_SUBCH];
  tq_offer offers[longint];

  // TAP AND GATE FACTS OF THE TENANT BUDGETS
  // Tenant of every candidate of an offer, from the map in force when it was in C1, and the causes
  // found by the last decide() with the throttles on
  int offer_tenant[longint][NUM_SUBCH][NUM_CAND];
  int cause_of[NUM_CAND];
  bit share_of[NUM_CAND];
  bit hot_of[NUM_CAND];
  int tenant_of[NUM_CAND];
  longint n_tenant_withheld[NUM_TENANTS], n_tenant_forced[NUM_TENANTS];
  longint cause_count[NUM_CAUSES];
  longint split_errors;  // tenant withholds with the tenant's demand within its headroom

  // hints as seen in each cycle
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] seen_urgent[longint], seen_pullin[longint], seen_rfm[longint];
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] seen_hot[longint];
  longint hint_checked, hint_errors, commit_errors;
  longint hot_checked, hot_errors, hot_cycles;  // hot mask against hint_rh_hot_o
  longint hot_first_checked[3];  // checks in cycles 1 to 3 after reset
  longint n_throttle[NUM_SUBCH][3], n_forced[NUM_SUBCH][3];

  // throttled activates judged against the minimum share with the window counted on the PHY
  longint share_checked, share_errors;
  int share_before;
  int max_report = 20;

  longint n_cycle;       // cycle number since reset, 1 first with rst_n high, 0 in reset
  int offer_n;

  // holds: offer number of the latest leave-out over each bank
  int hold_n[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  bit hold_by_held[NUM_SUBCH][NUM_RANKS][NUM_BANKS];

  // activate tracker, times are DRAM clocks from slot 0 of offer 1
  longint faw_t[NUM_SUBCH][NUM_RANKS][4];  // [3] newest
  int faw_v[NUM_SUBCH][NUM_RANKS][4];
  longint last_t[NUM_SUBCH][NUM_RANKS];
  int last_v[NUM_SUBCH][NUM_RANKS];
  longint bg_t[NUM_SUBCH][NUM_RANKS][NUM_BG];
  int bg_v[NUM_SUBCH][NUM_RANKS][NUM_BG];

  // starvation guard; offered marks a bank covered by a candidate since the previous tick
  int age[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  int new_age[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  bit aged[NUM_SUBCH];
  bit offered[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  longint restart_at[NUM_SUBCH][NUM_RANKS][NUM_BANKS];  // last tick that restarted the age
  longint restarts, expired_restarts;
  longint epoch_count;

  // reads and writes on the issue bus of the cycle
  int cas_passes[NUM_SUBCH][2];

  // PASSES ON THE PHY LANES, BY DECISION CYCLE
  // Activates per bucket since reset and reads and writes per cycle, each with the passes of the
  // classes that may go beyond a cap: urgent (hint_urgent_o of the rank high in the decision
  // cycle) and forced by the starvation guard
  int bucket_acts[NUM_SUBCH][NUM_RANKS][longint];
  int bucket_forced[NUM_SUBCH][NUM_RANKS][longint];
  int phy_tenant_acts[NUM_TENANTS][longint];
  int phy_tenant_share[NUM_TENANTS][longint];
  int phy_tenant_forced[NUM_TENANTS][longint];
  int col_pass[NUM_SUBCH][2][longint];
  int col_urgent[NUM_SUBCH][2][longint];
  int col_forced[NUM_SUBCH][2][longint];
  bit urgent_cycle[NUM_SUBCH][longint];  // some rank of the subchannel urgent

  // forced passes predicted for the lanes of the decision being closed, and the spacing of two
  // forced passes to one bank
  logic [CA_W+RANK_W+SLOT_W-1:0] forced_lane[NUM_SUBCH][$];
  longint forced_at[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  int forced_epoch[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  longint spacing_checked, spacing_errors;
  longint closest_forced = -1;
  longint phy_forced;  // forced passes of every kind since the start of the run
  longint cur_cycle;
  longint bucket_start[longint];

  function new();
    foreach (perm[s]) perm[s] = new();
    budget_idle = $test$plusargs("idle_budget");
    cas_idle = $test$plusargs("idle_cas");
    ref_idle = $test$plusargs("idle_ref");
    limit.combiner_idle = $test$plusargs("idle_combiner");
    limit.thermal_idle = $test$plusargs("idle_thermal");
    reset_state();
  endfunction

  function void set_timing(int faw, int rrd_s, int rrd_l);
    cfg.tfaw = faw;
    cfg.trrd_s = rrd_s;
    cfg.trrd_l = rrd_l;
  endfunction

  // A commit that completed at the end of cycle c. Tests that build the active set themselves
  // leave the steering fields as written, so their sanitizing rules are applied here too.
  function void commit(longint c, tq_active_cfg next);
    tq_active_cfg a = next.copy();
    if (a.rh_hot == 0) a.rh_hot = 1;
    if (a.rh_hot >= a.raammt) a.rh_hot = a.raammt > 1 ? a.raammt - 1 : 1;
    if (a.rh_gap == 0) a.rh_gap = 1;
    if (a.rh_burst == 0) a.rh_burst = 1;
    commits[c] = a;
  endfunction

  // Registers return to their reset values, TIMING among them
  function void reset_state();
    cfg = new();
    offer_n = 0;
    n_cycle = 0;
    epoch_count = 0;
    tb.reset();
    for (int s = 0; s < NUM_SUBCH; s++)
      for (int r = 0; r < NUM_RANKS; r++) begin
        bucket_acts[s][r].delete();
        bucket_forced[s][r].delete();
      end
    foreach (phy_tenant_acts[u]) begin
      phy_tenant_acts[u].delete();
      phy_tenant_share[u].delete();
      phy_tenant_forced[u].delete();
    end
    foreach (forced_at[s, r, b]) forced_at[s][r][b] = -1;
    bucket_start.delete();
    budget.reset();
    tenant.reset();
    cas.reset();
    limit.reset(cfg);
    refg.reset();
    foreach (hold_n[s, r, b]) begin
      hold_n[s][r][b] = -100;
      hold_by_held[s][r][b] = 1'b0;
      age[s][r][b] = 0;
      offered[s][r][b] = 1'b0;
    end
    rh.reset();
    // four activates and one per bank group at slot 0 of offer 1, all distances 255
    foreach (last_t[s, r]) begin
      for (int k = 0; k < 4; k++) begin
        faw_t[s][r][k] = 0;
        faw_v[s][r][k] = 255;
      end
      last_t[s][r] = 0;
      last_v[s][r] = 255;
      for (int g = 0; g < NUM_BG; g++) begin
        bg_t[s][r][g] = 0;
        bg_v[s][r][g] = 255;
      end
    end
  endfunction

  function longint first_legal(int s, int r, int bg);
    longint t = faw_t[s][r][0] + faw_v[s][r][0];
    if (last_t[s][r] + last_v[s][r] > t) t = last_t[s][r] + last_v[s][r];
    if (bg_t[s][r][bg] + bg_v[s][r][bg] > t) t = bg_t[s][r][bg] + bg_v[s][r][bg];
    return t;
  endfunction

  function bit held(int s, int r, logic [NUM_BANKS-1:0] scope, output bit renewed);
    bit h = 1'b0;
    renewed = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (scope[b] && hold_n[s][r][b] < offer_n && hold_n[s][r][b] >= offer_n - 3) begin
        h = 1'b1;
        renewed |= hold_by_held[s][r][b];
      end
    end
    return h;
  endfunction

  // Outcomes of one subchannel's offer against the current state; changes nothing. With steer set
  // the candidates that count as passed for the later ones (width, order, activates per rank and
  // the n of the permits) are those the block accepted.
  function void decide(int s, tq_offer o, bit use_throttle, output outcome_e res[NUM_CAND],
                       output bit renewed[NUM_CAND], input bit steer = 1'b0,
                       input logic [NUM_CAND-1:0] accept = '0);
    int passed = 0;
    bit act_rank[NUM_RANKS];
    logic [NUM_BANKS-1:0] left_scope[NUM_RANKS];
    int n_kind[3];
    int n_tenant[NUM_TENANTS];
    foreach (act_rank[r]) begin
      act_rank[r] = 1'b0;
      left_scope[r] = '0;
    end
    foreach (n_kind[k]) n_kind[k] = 0;
    foreach (n_tenant[u]) n_tenant[u] = 0;

    for (int j = 0; j < NUM_CAND; j++) begin
      cmd_class_e cls;
      int rank, bg, bank, kind;
      logic [NUM_BANKS-1:0] scope;
      longint t;
      bit ren;
      outcome_e out;
      int u, cause = 0;
      renewed[j] = 1'b0;
      if (use_throttle) begin
        cause_of[j] = 0;
        share_of[j] = 1'b0;
        tenant_of[j] = 0;
        hot_of[j] = 1'b0;
      end
      if (!o.valid[s][j]) begin
        res[j] = OUT_NONE;
        continue;
      end
      u = candidate_tenant(o, s, j);
      cls = tq_decode(o.ca0[s][j]);
      rank = int'(o.cs[s][j]);
      scope = tq_scope(cls, o.ca0[s][j]);
      bg = int'(o.ca0[s][j][CA_BG_LSB+:BG_W]);
      bank = 4 * bg + int'(o.ca0[s][j][CA_BA_LSB+:BA_W]);
      t = 8 * longint'(offer_n - 1) + longint'(o.slot[s][j]);
      kind = cls == CLS_ACT ? 0 : cls == CLS_RD ? 1 : 2;

      if (offer_n <= 3) out = OUT_RESET;
      else if (held(s, rank, scope, ren)) begin
        out = OUT_HELD;
        renewed[j] = ren;
      end
      else if ((left_scope[rank] & scope) != '0) out = OUT_ORDER;
      else if (passed >= NUM_PASS) out = OUT_WIDTH;
      else if (cls == CLS_ACT && (act_rank[rank] || t < first_legal(s, rank, bg))) out = OUT_TIMING;
      else if (cls == CLS_ACT && perm[s].raa_block[rank][bank]) out = OUT_RAA;
      else begin
        if (use_throttle && !tq_exempt_class(cls) && !(cls inside {CLS_RD, CLS_WR} && perm[s].urgent[rank]))
          cause = perm[s].refusals(cls, rank, n_kind[kind] + 1, u, n_tenant[u] + 1, cls == CLS_ACT ? bank : -1);
        if (cause != 0) out = age[s][rank][bank] >= 4 ? OUT_PASS_FORCED : OUT_THROTTLE;
        else out = OUT_PASS;
      end

      res[j] = out;
      if (use_throttle) begin
        cause_of[j] = cause;
        share_of[j] = cls == CLS_ACT && perm[s].min_share_ok[rank];
        tenant_of[j] = u;
        hot_of[j] = cls == CLS_ACT && perm[s].hot[rank][bank];
      end
      if (steer ? accept[j] === 1'b1 : out inside {OUT_PASS, OUT_PASS_FORCED}) begin
        passed++;
        if (cls == CLS_ACT) begin
          act_rank[rank] = 1'b1;
          n_tenant[u]++;
        end
        if (!tq_exempt_class(cls)) n_kind[kind]++;
      end else begin
        left_scope[rank] |= scope;
      end
    end
  endfunction

  // OFFERS AND HINTS AS DRIVEN AND SEEN
  function tq_pred offer(tq_offer o);
    offers[o.cycle] = o;
    offers.delete(o.cycle - 16);
    return null;
  endfunction

  function void hints(longint cycle, logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] urgent,
                      logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] pullin,
                      logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] rfm);
    seen_urgent[cycle] = urgent;
    seen_pullin[cycle] = pullin;
    seen_rfm[cycle] = rfm;
    seen_urgent.delete(cycle - 8);
    seen_pullin.delete(cycle - 8);
    seen_rfm.delete(cycle - 8);
  endfunction

  function void hot_hint(longint cycle, logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] hot);
    seen_hot[cycle] = hot;
    seen_hot.delete(cycle - 8);
  endfunction

  function void hot_error(longint d, string what);
    hot_errors++;
    if (hot_errors <= max_report) $display("HOT MASK MISMATCH cycle=%0d: %s", d, what);
  endfunction

  // hint_rh_hot_o against the model in every cycle: 0 while rst_n is low, and from the first
  // cycle after reset the mask of the counts, every one at RAAMMT until refresh lowers it
  function void check_hot(longint d, bit in_reset);
    if (!seen_hot.exists(d)) return;
    hot_cycles++;
    if (!in_reset && n_cycle <= 3) hot_first_checked[n_cycle - 1]++;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        logic [NUM_BANKS-1:0] want = '0;
        hot_checked++;
        if (!in_reset) for (int b = 0; b < NUM_BANKS; b++) want[b] = refg.hot_bank[s][r][b];
        if (seen_hot[d][s][r] !== want)
          hot_error(d, $sformatf("sub=%0d rank=%0d %s expected %h seen %h (H=%0d, M=%0d)", s, r,
                                 in_reset ? "in reset" : $sformatf("cycle %0d after reset", n_cycle),
                                 want, seen_hot[d][s][r], rh.hot_level, rh.in_force));
      end
    end
  endfunction

  function bit high(longint c);
    return offers.exists(c) && offers[c].rst_n;
  endfunction

  // PREDICTION FOR CYCLE c, THE DECISION OF CYCLE c - 1
  // got holds the outputs seen in cycle c; they steer the state only with exact off.
  function tq_pred get(longint c, tq_outputs got = null);
    longint d = c - 1;
    tq_offer o = offers.exists(d - 2) ? offers[d - 2] : null;
    tq_pred p = new();
    p.offer_cycle = d - 2;
    p.offer_n = 0;
    if (c <= LATENCY) return null;

    if (!high(d)) begin
      check_hot(d, 1'b1);
      reset_state();
      if (o != null && o.rst_n) p.lost = 1'b1;
      return p;
    end

    n_cycle++;
    cur_cycle = d;
    check_hints(d);
    check_hot(d, 1'b0);
    fill_permits();
    if (o != null && o.rst_n && high(d - 1) && n_cycle >= 3) begin
      offer_n++;
      p.offer_n = offer_n;
      decide_offer(o, p, got);
    end else if (o != null && o.rst_n) begin
      p.lost = 1'b1;
    end
    if (got != null) record(got);
    end_cycle(d);
    return p;
  endfunction

  function void fill_permits();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      perm[s].open_all();
      if (!budget_idle) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          perm[s].rank_ok[r] = budget.rank_ok[s][r];
          perm[s].min_share_ok[r] = budget.min_share_ok[s][r];
          perm[s].emer_rank_ok[r] = budget.emer_rank_ok[s][r];
        end
        perm[s].subch_allow = budget.subch_allow[s];
        perm[s].chan_allow = budget.chan_allow[s];
        foreach (perm[s].tenant_allow[u]) perm[s].tenant_allow[u] = tenant.allow[s][u];
      end
      if (!cas_idle) begin
        perm[s].rd_allow = cas.allow[s][0][0];
        perm[s].wr_allow = cas.allow[s][1][0];
        perm[s].emer_rd_allow = cas.allow[s][0][1];
        perm[s].emer_wr_allow = cas.allow[s][1][1];
      end
      perm[s].emergency = limit.emergency;
      for (int r = 0; r < NUM_RANKS; r++) perm[s].rh_permit[r] = rh.permit[s][r];
      if (!ref_idle) refg.fill(s, perm[s]);
    end
  endfunction

  function void check_hints(longint d);
    if (ref_idle || n_cycle < 2 || !seen_urgent.exists(d)) return;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        bit u = refg.urgent(s, r), q = refg.pullin_req(s, r), f = refg.rfm_req(s, r);
        hint_checked++;
        if (seen_urgent[d][s][r] !== u || seen_rfm[d][s][r] !== f ||
            ((exact || credit_only) && seen_pullin[d][s][r] !== q)) begin
          hint_errors++;
          if (hint_errors <= max_report)
            $display("HINT MISMATCH cycle=%0d sub=%0d rank=%0d expected urgent=%b pullin=%b rfm=%b seen %b/%b/%b",
                     d, s, r, u, q, f, seen_urgent[d][s][r], seen_pullin[d][s][r], seen_rfm[d][s][r]);
        end
      end
    end
  endfunction

  function void decide_offer(tq_offer o, tq_pred p, tq_outputs got);
    foreach (forced_lane[s]) forced_lane[s].delete();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      outcome_e res[NUM_CAND], free[NUM_CAND];
      bit ren[NUM_CAND], ren_free[NUM_CAND];
      int lane = 0;
      int cause[NUM_CAND], tenants[NUM_CAND];
      bit share[NUM_CAND], hot[NUM_CAND];
      decide(s, o, 1'b1, res, ren, !exact && got != null, got != null ? got.accept[s] : '0);
      cause = cause_of;
      share = share_of;
      tenants = tenant_of;
      hot = hot_of;
      decide(s, o, 1'b0, free, ren_free);
      cause_of = cause;
      if (!exact && got != null) steer(s, o, got.accept[s], res);
      for (int j = 0; j < NUM_CAND; j++) begin
        p.outcome[s][j] = res[j];
        p.tenant[s][j] = tenants[j];
        p.share[s][j] = share[j];
        p.hot[s][j] = hot[j];
        p.cause[s][j] = res[j] inside {OUT_THROTTLE, OUT_PASS_FORCED} ? cause_of[j] : 0;
        if (res[j] inside {OUT_THROTTLE, OUT_PASS_FORCED}) count_cause(s, j, res[j], cause_of[j], tenants[j]);
        p.hold_renewed[s][j] = ren[j];
        p.free_pass[s][j] = free[j] inside {OUT_PASS, OUT_PASS_FORCED};
        if (res[j] inside {OUT_THROTTLE, OUT_PASS_FORCED}) begin
          cmd_class_e cls = tq_decode(o.ca0[s][j]);
          int k = cls == CLS_ACT ? 0 : cls == CLS_RD ? 1 : 2;
          p.binding[s] = 1'b1;
          if (res[j] == OUT_THROTTLE) n_throttle[s][k]++;
          else n_forced[s][k]++;
          if (k == 0 && res[j] == OUT_THROTTLE && !perm[s].emergency && n_cycle > NUM_BUCKETS * tb.len) begin
            int held = window_acts(s, int'(o.cs[s][j]), tb.bucket);
            share_checked++;
            if (held < share_before) begin
              share_errors++;
              if (share_errors <= max_report)
                $display("SHARE ERROR cycle=%0d sub=%0d rank=%0d: activate throttled with %0d activates in the window, share %0d",
                         cur_cycle, s, o.cs[s][j], held, share_before);
            end
          end
        end
        if (res[j] inside {OUT_PASS, OUT_PASS_FORCED}) begin
          p.out.accept[s][j] = 1'b1;
          p.out.valid[s][lane] = 1'b1;
          p.out.ca0[s][lane] = o.ca0[s][j];
          p.out.ca1[s][lane] = o.ca1[s][j];
          p.out.cs[s][lane] = o.cs[s][j];
          p.out.slot[s][lane] = o.slot[s][j];
          if (res[j] == OUT_PASS_FORCED) forced_lane[s].push_back({o.ca0[s][j], o.cs[s][j], o.slot[s][j]});
          lane++;
        end
      end
      update(s, o, res, cause_of, share, tenants);
      if (rh_cov != null) sample_acts(s, o, res, hot);
    end
  endfunction

  // Activates by hot bank and outcome, as the model decided them
  function void sample_acts(int s, tq_offer o, outcome_e res[NUM_CAND], bit hot[NUM_CAND]);
    for (int j = 0; j < NUM_CAND; j++) begin
      int kind;
      if (res[j] == OUT_NONE || tq_decode(o.ca0[s][j]) != CLS_ACT) continue;
      case (res[j])
        OUT_PASS: kind = share_of[j] ? RH_OUT_SHARE : RH_OUT_PASS;
        OUT_PASS_FORCED: kind = RH_OUT_FORCED;
        OUT_THROTTLE: kind = (cause_of[j] & CAUSE_STEER) != 0 ? RH_OUT_STEERED : RH_OUT_THROTTLE;
        OUT_RAA: kind = RH_OUT_RAA;
        OUT_TIMING: kind = RH_OUT_TIMING;
        default: kind = RH_OUT_OTHER;
      endcase
      rh_cov.cg_rh_act.sample(8 * hot[j] + kind);
    end
  endfunction

  // Throttle causes of a withhold or forced pass. A tenant withhold needs the tenant's demand
  // above its headroom, since the split covers every demand within the headroom.
  function void count_cause(int s, int j, outcome_e res, int cause, int u);
    for (int i = 0; i < NUM_CAUSES; i++) cause_count[i] += cause[i];
    if (!cause[3]) return;
    if (res == OUT_THROTTLE) n_tenant_withheld[u]++;
    else n_tenant_forced[u]++;
    if (tenant.demand[0][u] + tenant.demand[1][u] <= tenant.head[u] && !tenant.unbound[u]) begin
      split_errors++;
      if (split_errors <= max_report)
        $display("TENANT SPLIT ERROR cycle=%0d sub=%0d cand=%0d tenant=%0d: withheld with demand %0d+%0d within headroom %0d",
                 cur_cycle, s, j, u, tenant.demand[0][u], tenant.demand[1][u], tenant.head[u]);
    end
  endfunction

  // TAP: tenant of a candidate and the demand of the offer in C1
  function int candidate_tenant(tq_offer o, int s, int j);
    if (offer_tenant.exists(o.cycle)) return offer_tenant[o.cycle][s][j];
    return map_class(cfg, int'(o.req_class[s][j]));
  endfunction

  static function int map_class(tq_active_cfg c, int k);
    return c.tenant_map[k] % NUM_TENANTS;
  endfunction

  // The offer of cycle d - 1 is in C1 during cycle d
  function void tap(longint d, output int act[NUM_SUBCH], output int per_tenant[NUM_SUBCH][NUM_TENANTS]);
    tq_offer o = offers.exists(d - 1) ? offers[d - 1] : null;
    foreach (act[s]) begin
      act[s] = 0;
      foreach (per_tenant[s][u]) per_tenant[s][u] = 0;
    end
    if (o == null) return;
    for (int s = 0; s < NUM_SUBCH; s++)
      for (int j = 0; j < NUM_CAND; j++)
        offer_tenant[o.cycle][s][j] = map_class(cfg, int'(o.req_class[s][j]));
    offer_tenant.delete(o.cycle - 16);
    if (!o.rst_n) return;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int j = 0; j < NUM_CAND; j++) begin
        int u = offer_tenant[o.cycle][s][j];
        if (!o.valid[s][j] || tq_decode(o.ca0[s][j]) != CLS_ACT) continue;
        if (act[s] < NUM_PASS) act[s]++;
        if (per_tenant[s][u] < NUM_PASS) per_tenant[s][u]++;
      end
    end
  endfunction

  // INEXACT RUNS: THE BLOCK'S ACCEPTS OVER THE MODEL'S OUTCOMES
  // A leave-out where the model passes becomes THROTTLE, the outcome of a closed energy credit,
  // and a pass where the model leaves out becomes PASS.
  function void steer(int s, tq_offer o, logic [NUM_CAND-1:0] accept, ref outcome_e res[NUM_CAND]);
    for (int j = 0; j < NUM_CAND; j++) begin
      cmd_class_e cls;
      int rank, bank, kind;
      string why;
      if (res[j] == OUT_NONE) continue;
      cls = tq_decode(o.ca0[s][j]);
      rank = int'(o.cs[s][j]);
      bank = int'(o.ca0[s][j][CA_BA_LSB+:BA_W+BG_W]);
      kind = cls == CLS_ACT ? 0 : cls == CLS_RD ? 1 : 2;
      if (res[j] == OUT_PASS && cls == CLS_ACT && perm[s].min_share_ok[rank] && accept[j] === 1'b1) share_passes++;
      if (res[j] inside {OUT_PASS, OUT_PASS_FORCED} && !tq_exempt_class(cls) && age[s][rank][bank] >= 4 &&
          !(cls inside {CLS_RD, CLS_WR} && perm[s].urgent[rank]))
        expired_checked++;
      if (accept[j] === 1'b1) begin
        if (!(res[j] inside {OUT_PASS, OUT_PASS_FORCED})) begin
          model_error(pass_errors, "PASS ERROR", s, o, j, $sformatf("passed, the model gives %s", tq_out_name(res[j])));
          res[j] = OUT_PASS;
        end
        continue;
      end
      if (!(res[j] inside {OUT_PASS, OUT_PASS_FORCED})) continue;

      // left out where the model passes: only the energy credit may do that
      why = "";
      if (res[j] == OUT_PASS_FORCED) why = "a pass the starvation guard forces";
      else if (tq_exempt_class(cls)) why = "an exempt class";
      else if (cls inside {CLS_RD, CLS_WR} && perm[s].urgent[rank]) why = "a read or write of an urgent rank";
      else if (cls == CLS_ACT && perm[s].min_share_ok[rank]) why = "an activate under the minimum share";
      else if (age[s][rank][bank] >= 4) why = "a candidate to an expired bank";
      if (why != "") model_error(credit_errors, "CREDIT ERROR", s, o, j, {"left out, but it is ", why});
      else if (credit_only) credit_left[s][kind]++;
      res[j] = OUT_THROTTLE;
      cause_of[j] = CAUSE_CREDIT;
    end
  endfunction

  function void model_error(ref longint count, input string tag, int s, tq_offer o, int j, string what);
    if (!credit_only) return;
    count++;
    if (count <= max_report)
      $display("%s cycle=%0d sub=%0d cand=%0d rank=%0d class=%s bank=%0d age=%0d: %s", tag, cur_cycle, s, j,
               o.cs[s][j], tq_decode(o.ca0[s][j]).name(), o.ca0[s][j][CA_BA_LSB+:BA_W+BG_W],
               age[s][int'(o.cs[s][j])][int'(o.ca0[s][j][CA_BA_LSB+:BA_W+BG_W])], what);
  endfunction

  function longint credit_left_total();
    longint n = 0;
    foreach (credit_left[s, k]) n += credit_left[s][k];
    return n;
  endfunction

  // Holds, tracker, starvation ages and the issue bus as the state units see it
  function void update(int s, tq_offer o, outcome_e res[NUM_CAND], int cause[NUM_CAND], bit share[NUM_CAND],
                       int tenants[NUM_CAND]);
    int next_age[NUM_RANKS][NUM_BANKS];
    bit steered[NUM_RANKS];
    foreach (steered[r]) steered[r] = 1'b0;
    foreach (next_age[r, b]) next_age[r][b] = age[s][r][b];
    for (int j = 0; j < NUM_CAND; j++) begin
      cmd_class_e cls;
      int rank, bg, ba, bank;
      logic [NUM_BANKS-1:0] scope;
      if (res[j] == OUT_NONE) continue;
      cls = tq_decode(o.ca0[s][j]);
      rank = int'(o.cs[s][j]);
      scope = tq_scope(cls, o.ca0[s][j]);
      bg = int'(o.ca0[s][j][CA_BG_LSB+:BG_W]);
      ba = int'(o.ca0[s][j][CA_BA_LSB+:BA_W]);
      bank = 4 * bg + ba;
      for (int b = 0; b < NUM_BANKS; b++) if (scope[b]) offered[s][rank][b] = 1'b1;
      if (cls == CLS_ACT && res[j] inside {OUT_TIMING, OUT_RAA}) budget.split_clear(s, rank, bank);
      if (res[j] == OUT_RAA) rh.n_raa_left[s]++;
      if (res[j] inside {OUT_PASS, OUT_PASS_FORCED}) begin
        if (!ref_idle) refg.passed(s, cls, rank, bg, ba);
        if (cls == CLS_ACT && perm[s].hot[rank][bank]) rh.charge(s, rank);
        if (cls == CLS_ACT) begin
          longint t = 8 * longint'(offer_n - 1) + longint'(o.slot[s][j]);
          budget.passed(s, rank);
          tenant.passed(tenants[j]);
          for (int k = 0; k < 3; k++) begin
            faw_t[s][rank][k] = faw_t[s][rank][k+1];
            faw_v[s][rank][k] = faw_v[s][rank][k+1];
          end
          faw_t[s][rank][3] = t;
          faw_v[s][rank][3] = cfg.tfaw;
          last_t[s][rank] = t;
          last_v[s][rank] = cfg.trrd_s;
          bg_t[s][rank][bg] = t;
          bg_v[s][rank][bg] = cfg.trrd_l;
        end
        if (cls inside {CLS_RD, CLS_WR}) begin
          int k = cls == CLS_RD ? 0 : 1;
          cas_passes[s][k]++;
        end
      end else begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (scope[b]) begin
            hold_n[s][rank][b] = offer_n;
            hold_by_held[s][rank][b] = res[j] == OUT_HELD;
          end
        end
        if (res[j] == OUT_THROTTLE) begin
          int alone = CAUSE_RANK | CAUSE_SUBCH | CAUSE_STEER | CAUSE_EMER;
          if (age[s][rank][bank] == 0) next_age[rank][bank] = 1;
          if (!ref_idle) refg.stalled(s, rank);
          if (cls == CLS_ACT && !share[j] && (cause[j] & (CAUSE_CHAN | CAUSE_TENANT)) != 0 && (cause[j] & alone) == 0)
            budget.held_back(s, tenants[j], rank, bank);
          if (cls == CLS_ACT && (cause[j] & alone) != 0) budget.split_clear(s, rank, bank);
          if (cls == CLS_ACT && (cause[j] & CAUSE_STEER) != 0) steered[rank] = 1'b1;
        end
      end
    end
    // a pass wins over a throttle of the same bank
    for (int j = 0; j < NUM_CAND; j++) begin
      cmd_class_e cls;
      if (!(res[j] inside {OUT_PASS, OUT_PASS_FORCED})) continue;
      cls = tq_decode(o.ca0[s][j]);
      if (!tq_exempt_class(cls))
        next_age[int'(o.cs[s][j])][4 * int'(o.ca0[s][j][CA_BG_LSB+:BG_W]) + int'(o.ca0[s][j][CA_BA_LSB+:BA_W])] = 0;
    end
    foreach (next_age[r, b]) new_age[s][r][b] = next_age[r][b];
    foreach (steered[r]) rh.n_steered[s][r] += steered[r];
    aged[s] = 1'b1;
  endfunction

  // END OF CYCLE d
  function void end_cycle(longint d);
    int demand_act[NUM_SUBCH];
    int demand_tenant[NUM_SUBCH][NUM_TENANTS];
    int e = cfg.starve_bound >> 2;
    bit tick;
    bit bucket_end = tb.bucket_end();
    if (e < 1) e = 1;

    // starvation ticks in cycles k*E, an age set in the same cycle stays at 1; an age whose bank
    // saw no candidate since the previous tick restarts instead
    tick = epoch_count + 1 >= e;
    epoch_count = tick ? 0 : epoch_count + 1;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      foreach (age[s][r, b]) begin
        int a = aged[s] ? new_age[s][r][b] : age[s][r][b];
        if (tick && !offered[s][r][b] && age[s][r][b] inside {[1:4]}) begin
          restarts++;
          if (age[s][r][b] == 4) expired_restarts++;
          restart_at[s][r][b] = d;
          a = 0;
        end else if (tick && age[s][r][b] inside {[1:3]} && a == age[s][r][b]) a++;
        age[s][r][b] = a;
        if (tick) offered[s][r][b] = 1'b0;
      end
      aged[s] = 1'b0;
    end

    // budgets and credits from the limits of this cycle, tenant budgets with the same priority
    tap(d, demand_act, demand_tenant);
    budget.end_cycle(n_cycle, tb.index(), bucket_end, limit.rank_limit, limit.subch_limit,
                     limit.chan_limit, cfg.min_share, cfg.emer_act, demand_act);
    for (int s = 0; s < NUM_SUBCH; s++)
      if (budget.reserve[s] && demand_tenant[s][budget.reserve_tenant[s]] < 1) demand_tenant[s][budget.reserve_tenant[s]] = 1;
    tenant.end_cycle(d, cfg, tb.index(), bucket_end, demand_tenant, budget.first_sub,
                     commits.exists(d) ? commits[d] : null);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int rate[2], emer[2], depth[2];
      rate = '{limit.rd_rate[s], limit.wr_rate[s]};
      emer = '{cfg.emer_rd_rate, cfg.emer_wr_rate};
      depth = '{cfg.rd_depth[s], cfg.wr_depth[s]};
      cas.update(s, cas_passes[s], rate, emer, depth, limit.emergency);
      cas_passes[s] = '{0, 0};
    end

    share_before = cfg.min_share;

    // refresh guard with the configuration of this cycle
    refg.trefi = cfg.trefi;
    refg.postpone = cfg.postpone;
    refg.pullin = cfg.pullin;
    refg.pullin_timeout = cfg.pullin_timeout;
    refg.raaimt = cfg.raaimt;
    refg.raammt = cfg.raammt;
    refg.ref_dec = cfg.ref_dec;
    refg.hot_level = rh.hot_level;
    if (!ref_idle) refg.end_cycle();

    // steering settings, buckets and permits of the next cycle; a block that rises with the
    // settings in force there is an RH_MMT event
    rh.note(d, cfg.rh_burst);
    rh.end_cycle(cfg, bucket_end);
    for (int s = 0; s < NUM_SUBCH; s++)
      for (int r = 0; r < NUM_RANKS; r++)
        if (refg.mmt_reach[s][r] && rh.in_force) begin
          tq_rh_event ev = new();
          ev.cycle = d + 1;
          ev.index = NUM_RANKS * s + r;
          ev.bank = refg.mmt_bank[s][r];
          rh.mmt_events.push_back(ev);
        end
    if (rh_cov != null) sample_steering();

    limit.end_cycle(d, cfg, bucket_end);

    // commit at a bucket end, then the timebase with the length of the next bucket
    if (commits.exists(d)) begin
      if (!bucket_end) begin
        commit_errors++;
        $display("COMMIT ERROR cycle=%0d: COMMIT_DONE seen after cycle %0d, which is not a bucket end (bucket %0d, %0d of %0d cycles)",
                 d + 1, d, tb.bucket, tb.pos + 1, tb.len);
      end
      cfg = commits[d];
      commits.delete(d);
    end
    if (bucket_end) bucket_start[tb.bucket + 1] = d + 1;
    if (tb.bucket == 0 && tb.pos == 0) bucket_start[0] = d;
    tb.advance(cfg.bucket_len);
    limit.publish(cfg);
  endfunction

  // Permits, floor, ramp and flag clears of the cycle just closed
  function void sample_steering();
    foreach (rh.phases[i]) rh_cov.cg_rh_ramp.sample(rh.phases[i]);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      if (budget.last_clear_pass[s]) rh_cov.cg_rh_flag.sample(0);
      if (budget.last_clear_rule[s]) rh_cov.cg_rh_flag.sample(1);
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (rh.in_force) rh_cov.cg_rh_bucket.sample(rh.permit[s][r], rh.at_floor[s][r], rh.dropped[s][r]);
      end
    end
  endfunction

  // MEASUREMENTS
  function void clear_columns();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int k = 0; k < 2; k++) begin
        col_pass[s][k].delete();
        col_urgent[s][k].delete();
        col_forced[s][k].delete();
      end
      urgent_cycle[s].delete();
    end
  endfunction

  static function int at(ref int counts[longint], input longint key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  function int col_at(int s, int k, longint cycle);
    return at(col_pass[s][k], cycle);
  endfunction

  function int col_urgent_at(int s, int k, longint cycle);
    return at(col_urgent[s][k], cycle);
  endfunction

  function int col_forced_at(int s, int k, longint cycle);
    return at(col_forced[s][k], cycle);
  endfunction

  function bit urgent_at(int s, longint cycle);
    return urgent_cycle[s].exists(cycle);
  endfunction

  // Bucket since reset that holds the cycle
  function longint bucket_of(longint cycle);
    longint k = -1;
    foreach (bucket_start[b]) if (bucket_start[b] <= cycle) k = b;
    return k;
  endfunction

  function int acts_in(int s, int r, longint k);
    return at(bucket_acts[s][r], k);
  endfunction

  function int forced_in(int s, int r, longint k);
    return at(bucket_forced[s][r], k);
  endfunction

  // Activates in the window that ends with bucket k; r < 0 sums the subchannel, s < 0 the channel
  function int window_acts(int s, int r, longint k, bit forced_only = 0);
    int n = 0;
    for (longint b = k - NUM_BUCKETS + 1; b <= k; b++)
      for (int ss = 0; ss < NUM_SUBCH; ss++)
        for (int rr = 0; rr < NUM_RANKS; rr++)
          if ((s < 0 || s == ss) && (r < 0 || r == rr)) n += forced_only ? forced_in(ss, rr, b) : acts_in(ss, rr, b);
    return n;
  endfunction

  // Passes of tenant u on the PHY in the window that ends with bucket k
  function int window_tenant(int u, longint k, int what = TW_ALL);
    int n = 0;
    for (longint b = k - NUM_BUCKETS + 1; b <= k; b++)
      n += what == TW_SHARE ? at(phy_tenant_share[u], b) : what == TW_FORCED ? at(phy_tenant_forced[u], b) :
           at(phy_tenant_acts[u], b);
    return n;
  endfunction

  // Tenant of the command on a lane, from the class it was offered with
  function int lane_tenant(int s, tq_outputs got, int i);
    tq_offer o = offers.exists(cur_cycle - 2) ? offers[cur_cycle - 2] : null;
    if (o == null) return 0;
    for (int j = 0; j < NUM_CAND; j++)
      if (o.valid[s][j] && o.ca0[s][j] === got.ca0[s][i] && o.cs[s][j] === got.cs[s][i] &&
          o.slot[s][j] === got.slot[s][i])
        return candidate_tenant(o, s, j);
    return 0;
  endfunction

  // PASSES SEEN ON THE PHY, DECIDED IN THE CYCLE BEING CLOSED
  // A lane counts as forced when it carries a command that the model passed with PASS_FORCED. A
  // pass the model did not predict therefore falls in no class beyond the cap.
  function void record(tq_outputs got);
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] urgent = seen_urgent.exists(cur_cycle) ? seen_urgent[cur_cycle] : '0;
    int e = cfg.starve_bound >> 2;
    if (e < 1) e = 1;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      if (urgent[s] != '0) urgent_cycle[s][cur_cycle] = 1'b1;
      for (int i = 0; i < NUM_PASS; i++) begin
        cmd_class_e cls;
        int r, bank, k;
        bit forced = 1'b0;
        if (got.valid[s][i] !== 1'b1) continue;
        cls = tq_decode(got.ca0[s][i]);
        if (tq_exempt_class(cls)) continue;
        r = int'(got.cs[s][i]);
        bank = int'(got.ca0[s][i][CA_BA_LSB+:BA_W+BG_W]);
        foreach (forced_lane[s][q])
          if (forced_lane[s][q] === {got.ca0[s][i], got.cs[s][i], got.slot[s][i]}) forced = 1'b1;
        if (forced) phy_forced++;
        if (cls == CLS_ACT) begin
          int u = lane_tenant(s, got, i);
          bit share = window_acts(s, r, tb.bucket) < share_before;
          if (perm[s].hot[r][bank] && !share && !forced) rh.plain_pass(s, r, cur_cycle);
          phy_tenant_acts[u][tb.bucket] = at(phy_tenant_acts[u], tb.bucket) + 1;
          if (share) phy_tenant_share[u][tb.bucket] = at(phy_tenant_share[u], tb.bucket) + 1;
          else if (forced) phy_tenant_forced[u][tb.bucket] = at(phy_tenant_forced[u], tb.bucket) + 1;
          bucket_acts[s][r][tb.bucket] = acts_in(s, r, tb.bucket) + 1;
          if (forced) bucket_forced[s][r][tb.bucket] = forced_in(s, r, tb.bucket) + 1;
        end else begin
          k = cls == CLS_RD ? 0 : 1;
          col_pass[s][k][cur_cycle] = col_at(s, k, cur_cycle) + 1;
          if (urgent[s][r] === 1'b1) col_urgent[s][k][cur_cycle] = col_urgent_at(s, k, cur_cycle) + 1;
          else if (forced) col_forced[s][k][cur_cycle] = col_forced_at(s, k, cur_cycle) + 1;
        end
        if (!forced || !exact) continue;

        // two forced passes to one bank, E unchanged, are 2E + 3 cycles apart or more
        if (forced_at[s][r][bank] >= 0 && forced_epoch[s][r][bank] == e) begin
          longint gap = cur_cycle - forced_at[s][r][bank];
          spacing_checked++;
          if (closest_forced < 0 || gap < closest_forced) closest_forced = gap;
          if (gap < 2 * e + 3) begin
            spacing_errors++;
            if (spacing_errors <= max_report)
              $display("FORCED SPACING ERROR cycle=%0d sub=%0d rank=%0d bank=%0d: forced passes %0d cycles apart, E=%0d",
                       cur_cycle, s, r, bank, gap, e);
          end
        end
        forced_at[s][r][bank] = cur_cycle;
        forced_epoch[s][r][bank] = e;
      end
      forced_lane[s].delete();
    end
  endfunction
endclass
