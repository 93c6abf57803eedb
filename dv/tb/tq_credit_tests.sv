package tq_credit_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;
  import tq_pwr_env_pkg::*;
  import tq_pwr_test_pkg::*;

  localparam longint FULL_BUDGET = 64'h0FFF_F000;  // 65535 mW in units of 2^-12 mW
  localparam longint REFILL_MAX = (64'd1 << EREFILL_W) - 1;
  localparam longint CREDIT_FLOOR = -(64'sd1 <<< (ECREDIT_W - 1));

  // A budget change reaches the refill 3 to 7 cycles later, and one more cycle is allowed as margin
  localparam int REFILL_LAG_MIN = 3;
  localparam int REFILL_LAG_MAX = 8;

  localparam int STATUS_IN_FORCE = 16;  // STATUS.CREDIT_IN_FORCE

  typedef enum int {PERMIT_CLOSED, PERMIT_OPEN, PERMIT_UNKNOWN} permit_e;

  typedef class tq_credit_starve;

  function automatic longint refill_of(longint budget);
    longint r = (budget * 25) >>> 11;
    return r > REFILL_MAX ? REFILL_MAX : r;
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic longint min2(longint a, longint b);
    return a < b ? a : b;
  endfunction

  // TERMS OF THE ENERGY BOUND OVER ONE INTERVAL
  // Energies in pJ, the refill sum in 1/16 pJ
  class tq_energy_terms;
    longint a, b;
    longint energy, urgent, share, exempt, refill;
    longint cap;  // the credit's cap before decision a, 1/16 pJ: D of the bound times 16
    bit in_force;

    function string image();
      return $sformatf("decisions %0d..%0d: E=%0d pJ, refills/16=%0.1f, E_U=%0d, E_M=%0d, E_X=%0d, D=%0.1f pJ", a, b,
                       energy, real'(refill) / 16.0, urgent, share, exempt, real'(cap) / 16.0);
    endfunction
  endclass

  // ENERGY CREDIT MONITOR
  // Follows the credit from the ports alone. The applied budget is modelled from MODE, the bucket
  // ends and the budget registers as two trajectories (earliest and latest change of the source),
  // and the refill from the conversion lag, so the credit is known as a range. Every pass on the PHY
  // lanes is charged with the weights, and every interval of decisions with the credit in force is
  // held against the bound of the specification, term by term.
  class tq_credit_monitor extends tq_port_monitor;
    // REGISTERS IN FORCE
    // Set before the credit is first put in force and not changed while it is
    int w_act = 2000, w_rd = 1200, w_wr = 1400, w_ref_ab = 40000, w_ref_sb = 6000;
    int depth = 16384;
    int budget_step = 16;
    int budget_min = 256, budget_max = 65535, safe_budget = 4096;
    longint u_value = FULL_BUDGET;   // controller output while the source is usable
    longint entry_lo = FULL_BUDGET;  // B_E << 12 at an entry, lowest and highest
    longint entry_hi = FULL_BUDGET;
    longint none_lo = -1;            // first cycle with pwr_src SRC_NONE, earliest and latest
    longint none_hi = -1;

    // STATE PER CYCLE, INDEX CYCLE - base
    longint base = -1;
    longint a_lo = FULL_BUDGET, a_hi = FULL_BUDGET;
    bit mode2[$];
    bit bucket_end[$];
    longint conv_lo[$], conv_hi[$];
    longint r_lo[$], r_hi[$];
    bit in_lo[$], in_hi[$];
    longint c_lo[$], c_hi[$];
    permit_e permit[$];
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] urgent[$];
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] share_ok[$];

    // ENERGY BY DECISION CYCLE, INDEX CYCLE - base
    longint e_all[$], e_urgent[$], e_share[$], e_exempt[$];

    // BOUND OVER EVERY INTERVAL
    longint prefix, min_prefix, min_at;
    longint min_key;  // least prefix plus 16 D of an interval start
    longint worst_excess = -(64'sd1 <<< 60), worst_a = -1, worst_b = -1;
    longint most_over = -(64'sd1 <<< 60), most_over_a = -1, most_over_b = -1;
    longint intervals_open;          // decisions ending an interval with the credit in force

    // PERMIT AT THE PORTS
    longint n_decisions[3];
    longint n_closed_pass;           // throttled-class passes outside U and M with the permit 0
    longint n_open_left;             // reads left out with the permit 1, in credit-only runs
    bit credit_only;                 // no throttle but the credit can refuse a read
    tq_leave_rules rules = new();
    longint floor_cycles;            // cycles in which the credit may be at its saturation value

    // starvation tracker of the aliasing test
    tq_credit_starve starve;

    function new(tq_cmd_env env, virtual tq_cmd_if vif);
      super.new(env, vif, "CREDIT");
      foreach (n_decisions[k]) n_decisions[k] = 0;
    endfunction

    function int weight_max();
      return int'(max2(w_act, max2(w_rd, w_wr)));
    endfunction

    function longint peak();
      return min2(refill_of(FULL_BUDGET), 64 * longint'(weight_max()));
    endfunction

    function int weight(cmd_class_e cls);
      case (cls)
        CLS_ACT: return w_act;
        CLS_RD: return w_rd;
        CLS_WR: return w_wr;
        CLS_REF_AB: return w_ref_ab;
        CLS_REF_SB: return w_ref_sb;
        default: return 0;
      endcase
    endfunction

    function int ix(longint c);
      return int'(c - base);
    endfunction

    function bit known(longint c);
      return base >= 0 && c >= base && c - base < c_lo.size();
    endfunction

    // Credit range of cycle c, in 1/16 pJ
    function void level(longint c, output longint lo, output longint hi);
      lo = c_lo[ix(c)];
      hi = c_hi[ix(c)];
    endfunction

    function permit_e permit_at(longint c);
      return known(c) ? permit[ix(c)] : PERMIT_UNKNOWN;
    endfunction

    // Mean command power of decisions from..to in mW, from the weights
    function real mean_mw(longint from, longint to);
      longint sum = 0;
      for (longint d = from; d <= to; d++) sum += e_all[ix(d)];
      return real'(sum) / real'(to - from + 1) * MW_PER_PJ_CYCLE;
    endfunction

    // Controller output and entry budget, both at mw
    function void pin_request(int mw);
      u_value = longint'(mw) << 12;
      entry_lo = longint'(mw) << 12;
      entry_hi = longint'(mw) << 12;
    endfunction

    // Applied budget range of the last cycle modelled, in 2^-12 mW
    function void budget(output longint lo, output longint hi);
      lo = a_lo;
      hi = a_hi;
    endfunction

    // REQUEST AND APPLIED BUDGET
    function longint request(longint c, bit m2, bit high);
      longint none = high ? none_lo : none_hi;
      longint safe = longint'(safe_budget) << 12;
      if (!m2) return FULL_BUDGET;
      if (none >= 0 && c >= none) return safe;
      return u_value;
    endfunction

    function longint next_budget(longint a, longint c, bit m2, bit m2_prev, bit bend, bit high);
      longint r = request(c, m2, high);
      longint step = longint'(budget_step) << 12;
      if (m2 && !m2_prev) return min2(a, high ? entry_hi : entry_lo);
      if (r <= a) return r;
      if (bend) return min2(r, a + step);
      return a;
    endfunction

    // ONE CYCLE
    // Called after the environment's step of cycle c. The PHY lanes of c carry the decisions of
    // c - 1, and the model's configuration, timebase and permits are those of cycle c.
    virtual function void step(longint c);
      int i;
      bit m2, m2_prev, bend;
      longint rl = 64'h7FFF_FFFF_FFFF, rh = 0, q;
      logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] ok;

      if (base < 0) begin
        base = c;
        c_lo.push_back(0);
        c_hi.push_back(0);
        in_lo.push_back(1'b0);
        in_hi.push_back(1'b0);
        permit.push_back(PERMIT_OPEN);
        prefix = 0;
        min_prefix = 0;
        min_key = 0;
        min_at = c;
      end
      if (env.low.exists(c)) begin
        err(c, "reset of the block during a credit measurement");
        return;
      end
      i = ix(c);

      // SNAPSHOT OF CYCLE c
      m2 = ((env.model.cfg.mode >> MODE_PWRCAP) & 1) != 0;
      m2_prev = i > 0 ? mode2[i-1] : 1'b0;
      bend = env.model.tb.bucket_end();
      foreach (env.model.budget.min_share_ok[s, r]) ok[s][r] = env.model.budget.min_share_ok[s][r];
      mode2.push_back(m2);
      bucket_end.push_back(bend);
      urgent.push_back(vif.hint_urgent);
      share_ok.push_back(ok);

      // REFILL OF CYCLE c
      conv_lo.push_back(refill_of(a_lo));
      conv_hi.push_back(refill_of(a_hi));
      for (int k = REFILL_LAG_MIN; k <= REFILL_LAG_MAX; k++) begin
        longint lo = i - k < 0 ? refill_of(FULL_BUDGET) : conv_lo[i-k];
        longint hi = i - k < 0 ? refill_of(FULL_BUDGET) : conv_hi[i-k];
        rl = min2(rl, lo);
        rh = max2(rh, hi);
      end
      r_lo.push_back(rl);
      r_hi.push_back(rh);

      // PASSES OF DECISION c - 1
      q = charge(c, i);

      // CREDIT AND PERMIT OF CYCLE c + 1
      begin
        longint cap_lo = cap_of(rl), cap_hi = cap_of(rh);
        longint nl, nh;
        bit il = in_lo[i], ih = in_hi[i];
        if (!ih) begin
          nl = 0;
          nh = 0;
        end else begin
          nl = min2(cap_lo, max2(CREDIT_FLOOR, c_lo[i] + rl - 16 * q));
          nh = min2(cap_hi, max2(CREDIT_FLOOR, c_hi[i] + rh - 16 * q));
          if (!il) begin
            nl = min2(nl, 0);
            nh = max2(nh, 0);
          end
          // Charges are lost only at the saturation value, far below zero, where every pass went
          // through a closed permit, so the bound still applies. The cycles are counted.
          if (nl == CREDIT_FLOOR) floor_cycles++;
        end
        c_lo.push_back(nl);
        c_hi.push_back(nh);
        if (!ih || nl >= 0) permit.push_back(PERMIT_OPEN);
        else if (il && nh < 0) permit.push_back(PERMIT_CLOSED);
        else permit.push_back(PERMIT_UNKNOWN);
        in_hi.push_back(m2 || (ih && rl < peak()));
        in_lo.push_back(m2 || (il && rh < peak()));
      end

      // APPLIED BUDGET OF CYCLE c + 1
      a_lo = next_budget(a_lo, c, m2, m2_prev, bend, 1'b0);
      a_hi = next_budget(a_hi, c, m2, m2_prev, bend, 1'b1);

      if (i >= 1) bound(c - 1);
    endfunction

    // Energy of the lanes of cycle c, sorted by class for decision c - 1, returned as Q in pJ
    function longint charge(longint c, int i);
      longint total = 0, eu = 0, em = 0, ex = 0;
      longint d = c - 1;
      tq_offer o = env.offers.exists(c - LATENCY) ? env.offers[c - LATENCY] : null;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int l = 0; l < NUM_PASS; l++) begin
          cmd_class_e cls;
          int r, w;
          if (vif.phy_valid[s][l] !== 1'b1) continue;
          cls = tq_decode(vif.phy_ca0[s][l]);
          r = int'(vif.phy_cs[s][l]);
          w = weight(cls);
          total += w;
          if (i < 1) continue;
          if (tq_exempt_class(cls)) ex += w;
          else if (cls inside {CLS_RD, CLS_WR} && urgent[i-1][s][r] === 1'b1) eu += w;
          else if (cls == CLS_ACT && share_ok[i-1][s][r] === 1'b1) em += w;
          else if (permit[i-1] == PERMIT_CLOSED) begin
            n_closed_pass++;
            if (starve != null) starve.closed_pass(d, s, r, cls);
          end
        end
      end
      if (i >= 1) begin
        e_all.push_back(total);
        e_urgent.push_back(eu);
        e_share.push_back(em);
        e_exempt.push_back(ex);
        n_decisions[int'(permit[i-1])]++;
        if (o != null) responses(d, o, i - 1);
      end
      return total;
    endfunction

    // Leave-outs of the offer decided in d, with the hold, order and width rules
    function void responses(longint d, tq_offer o, int j);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        rules.start_offer();
        for (int k = 0; k < NUM_CAND; k++) begin
          cmd_class_e cls;
          int r;
          bit acc, explained;
          if (!o.valid[s][k]) continue;
          cls = tq_decode(o.ca0[s][k]);
          r = int'(o.cs[s][k]);
          acc = vif.sched_accept[s][k] === 1'b1;
          explained = rules.take(s, r, tq_scope(cls, o.ca0[s][k]), acc, d);
          if (starve != null && cls == CLS_RD && o.cmd[s][k] != null)
            starve.offer(d, s, o.cmd[s][k], acc, explained, permit[j], urgent[j][s][r] === 1'b1);
          if (credit_only && cls == CLS_RD && !acc && !explained && permit[j] == PERMIT_OPEN) begin
            n_open_left++;
            err(d + 1, $sformatf("read sub%0d r%0d bank %0d left out in decision %0d with the credit permit 1 (credit %0d..%0d)",
                                 s, r, int'(o.ca0[s][k][CA_BA_LSB+:BA_W+BG_W]), d, c_lo[j], c_hi[j]));
          end
        end
        rules.end_offer(s, d);
      end
    endfunction

    // The cap of the credit for a refill, 1/16 pJ: the depth or 256 cycles of the refill
    function longint cap_of(longint refill);
      longint bank = min2(256 * refill, -CREDIT_FLOOR - 1);
      return max2(16 * longint'(depth), bank);
    endfunction

    // 16 D for an interval that starts with decision a, from the largest refill of the cycle before
    function longint cap_before(longint a);
      int j = ix(a);
      return cap_of(j == 0 ? r_hi[0] : r_hi[j-1]);
    endfunction

    // Intervals a..b that end with decision b, with every cycle from a to b - 1 in force. D depends
    // on the start, so the least prefix is kept with the start's D added.
    function void bound(longint b);
      int j = ix(b);
      longint w = weight_max();
      longint y = 16 * (e_all[j] - e_urgent[j] - e_share[j] - e_exempt[j]) - r_hi[j];
      longint key = prefix + cap_before(b);
      longint over, excess;
      if (j == 0 || !in_lo[j-1]) begin
        min_prefix = prefix;
        min_at = b;
        min_key = key;
      end else begin
        if (prefix < min_prefix) begin
          min_prefix = prefix;
          min_at = b;
        end
        if (key < min_key) min_key = key;
      end
      prefix += y;
      over = prefix - min_prefix + r_hi[j];
      excess = prefix + r_hi[j] - min_key - 16 * 8 * w;
      if (j > 0 && in_lo[j-1]) intervals_open++;
      if (over > most_over) begin
        most_over = over;
        most_over_a = min_at;
        most_over_b = b;
      end
      if (excess > worst_excess) begin
        worst_excess = excess;
        worst_a = min_at;
        worst_b = b;
      end
    endfunction

    // Terms of the bound over decisions a..b
    function tq_energy_terms terms(longint a, longint b);
      tq_energy_terms t = new();
      t.a = a;
      t.b = b;
      t.cap = cap_before(a);
      t.in_force = 1'b1;
      for (longint d = a; d <= b; d++) begin
        int j = ix(d);
        t.energy += e_all[j];
        t.urgent += e_urgent[j];
        t.share += e_share[j];
        t.exempt += e_exempt[j];
        if (d < b) begin
          t.refill += r_hi[j];
          if (!in_lo[j]) t.in_force = 1'b0;
        end
      end
      return t;
    endfunction

    // Bound of decisions a..b against the specification, with forced passes at most forced
    function bit holds(tq_energy_terms t, longint forced, output longint margin);
      longint w = weight_max();
      longint rhs = t.cap + 16 * (8 * w + t.urgent + t.share + t.exempt + forced * w) + t.refill;
      margin = rhs - 16 * t.energy;
      return margin >= 0;
    endfunction

    // Decisions from a to b, bucket by bucket, the first bucket starting at a
    function void bucket_spans(longint a, longint b, ref longint first[$], ref longint last[$]);
      longint start = a;
      first.delete();
      last.delete();
      for (longint d = a; d <= b; d++) begin
        if (bucket_end[ix(d)]) begin
          first.push_back(start);
          last.push_back(d);
          start = d + 1;
        end
      end
    endfunction
  endclass

  // ONE READ UNDER THE CREDIT RHYTHM
  class tq_credit_read;
    tq_cmd cmd;
    int sub, rank, bank;
    longint first_offer, first_left = -1, passed = -1;
    int offers, left_out;
    bit all_closed = 1'b1;           // every leave-out fell in a cycle with the permit 0
    bit forced;
  endclass

  // STARVATION UNDER THE CREDIT RHYTHM
  // Reads are followed from their first throttle leave-out to their pass. A read is an aliasing
  // case when it was left out at least twice, every time with the permit 0, while a younger read
  // to another bank of its rank passed.
  class tq_credit_starve;
    int bound;                       // STARVE_BOUND plus one replay
    tq_credit_read reads[int unsigned];
    longint pass_cycle[NUM_SUBCH][NUM_RANKS][$];
    int pass_bank[NUM_SUBCH][NUM_RANKS][$];
    longint pass_first[NUM_SUBCH][NUM_RANKS][$];
    longint measured, aliased, aliased_forced, over_bound, worst_wait = -1, worst_alias_wait = -1;
    longint closed_reads[$];         // decisions of read passes with the permit 0, not urgent
    int errors;

    function new(int bound);
      this.bound = bound;
    endfunction

    function void closed_pass(longint d, int s, int r, cmd_class_e cls);
      if (cls == CLS_RD) closed_reads.push_back(d);
    endfunction

    function void offer(longint d, int s, tq_cmd c, bit acc, bit other, permit_e p, bit urgent);
      tq_credit_read x;
      if (!reads.exists(c.id)) begin
        x = new();
        x.cmd = c;
        x.sub = s;
        x.rank = c.rank;
        x.bank = c.bank();
        x.first_offer = c.first_offer;
        reads[c.id] = x;
      end
      x = reads[c.id];
      x.offers++;
      if (!acc) begin
        if (other) return;
        x.left_out++;
        if (p != PERMIT_CLOSED) x.all_closed = 1'b0;
        if (x.first_left < 0) x.first_left = d;
        return;
      end
      x.passed = d;
      x.forced = p == PERMIT_CLOSED && !urgent;
      finish(x);
      pass_cycle[s][x.rank].push_back(d);
      pass_bank[s][x.rank].push_back(x.bank);
      pass_first[s][x.rank].push_back(x.first_offer);
      if (pass_cycle[s][x.rank].size() > 1024) begin
        void'(pass_cycle[s][x.rank].pop_front());
        void'(pass_bank[s][x.rank].pop_front());
        void'(pass_first[s][x.rank].pop_front());
      end
      reads.delete(c.id);
    endfunction

    function void finish(tq_credit_read x);
      longint wait_cycles;
      bit younger = 1'b0;
      if (x.first_left < 0) return;
      wait_cycles = x.passed - x.first_left;
      measured++;
      if (wait_cycles > worst_wait) worst_wait = wait_cycles;
      foreach (pass_cycle[x.sub][x.rank][k])
        if (pass_cycle[x.sub][x.rank][k] > x.first_left && pass_bank[x.sub][x.rank][k] != x.bank &&
            pass_first[x.sub][x.rank][k] > x.first_offer)
          younger = 1'b1;
      if (x.left_out >= 2 && x.all_closed && younger) begin
        aliased++;
        if (x.forced) aliased_forced++;
        if (wait_cycles > worst_alias_wait) worst_alias_wait = wait_cycles;
        if (aliased <= 5)
          $display("INFO credit_e1 aliasing read sub%0d r%0d bank %0d: first offer %0d, first left out %0d, %0d offers, %0d left out in closed cycles, passed %0d%s after %0d cycles",
                   x.sub, x.rank, x.bank, x.first_offer, x.first_left, x.offers, x.left_out, x.passed,
                   x.forced ? " forced" : "", wait_cycles);
      end
      if (wait_cycles > bound) begin
        over_bound++;
        errors++;
        if (over_bound <= 10)
          $display("TEST ERROR credit_e1: read sub%0d r%0d bank %0d first left out in decision %0d passed in %0d, %0d cycles later, bound STARVE_BOUND + 8 = %0d (%0d offers, %0d left out, all in closed cycles %0b)",
                   x.sub, x.rank, x.bank, x.first_left, x.passed, wait_cycles, bound, x.offers, x.left_out,
                   x.all_closed);
      end
    endfunction

    // Reads still waiting at the end
    function void close(longint now);
      foreach (reads[id]) begin
        tq_credit_read x = reads[id];
        if (x.first_left >= 0 && now - x.first_left > bound) begin
          over_bound++;
          errors++;
          if (over_bound <= 10)
            $display("TEST ERROR credit_e1: read sub%0d r%0d bank %0d first left out in decision %0d has not passed %0d cycles later, bound %0d",
                     x.sub, x.rank, x.bank, x.first_left, now - x.first_left, bound);
        end
      end
    endfunction
  endclass

  // BASE OF THE CREDIT TESTS
  class tq_credit_test extends tq_pwr_test;
    tq_credit_monitor mon;
    bit [31:0] forced_start, throttled_start;
    int in_force_reads;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      inexact();
      credit_only = 1'b1;
      cfg.density = 4;
      cfg.p_full = 100;
      cfg.p_idle = 0;
      cfg.req_rate = 100;
      cfg.p_row_hit = 50;
      cfg.p_ap = 30;
      cfg.p_write = 40;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
      cfg.p_mode = 0;
    endfunction

    task start_monitor();
      mon = new(env, vif);
      fork
        mon.run();
      join_none
      wait_cycles(1);
    endtask

    // Weights, credit and budget registers; the monitor takes the sanitized values
    task program_credit(int act, int rd, int wr, int ref_ab, int ref_sb, int depth, int step, int bmin,
                        int bmax, int safe);
      int heaviest = act > rd ? act : rd;
      if (wr > heaviest) heaviest = wr;
      reg_write(REG_EW_CMD0, {16'(rd), 16'(act)});
      reg_write(REG_EW_CMD1, 32'(wr));
      reg_write(REG_EW_REF, {16'(ref_sb), 16'(ref_ab)});
      reg_write(REG_CREDIT_CFG, {12'(step), 20'(depth)});
      reg_write(REG_PI_LIMITS, {16'(bmax), 16'(bmin)});
      reg_write(REG_PI_CFG, {16'(safe), 16'd500});
      mon.w_act = act;
      mon.w_rd = rd;
      mon.w_wr = wr;
      mon.w_ref_ab = ref_ab;
      mon.w_ref_sb = ref_sb;
      mon.depth = depth < 4 * heaviest ? 4 * heaviest : depth;
      mon.budget_step = step == 0 ? 1 : step;
      mon.budget_max = bmax == 0 ? 1 : bmax;
      mon.budget_min = bmin > mon.budget_max ? mon.budget_max : bmin;
      mon.safe_budget = safe < mon.budget_min ? mon.budget_min : safe > mon.budget_max ? mon.budget_max : safe;
    endtask

    // The active CREDIT_CFG must hold what the monitor takes
    task check_credit_cfg();
      bit [31:0] data;
      bit [31:0] want = {12'(mon.budget_step), 20'(mon.depth)};
      reg_read(REG_CREDIT_CFG + ACTIVE_OFFSET, data);
      if (data !== want) fail($sformatf("active CREDIT_CFG reads %h, expected %h", data, want));
    endtask

    task commit_mode(bit [3:0] mode, output longint visible);
      reg_write(REG_MODE, {28'h0, mode});
      reg_commit();
      visible = env.commit_cycle + 1;
      $display("INFO %s MODE %h from cycle %0d", name, mode, visible);
    endtask

    // CREDIT_LEVEL against the credit range of the cycles the read can have sampled
    task check_level(output longint value);
      bit [31:0] data;
      longint t0 = now(), t1, lo = 64'h7FFF_FFFF_FFFF, hi = -(64'sd1 <<< 60);
      reg_read(REG_CREDIT_LEVEL, data);
      t1 = now();
      wait_cycles(2);
      value = longint'(signed'(data));
      for (longint c = t0; c <= t1 + 1; c++) begin
        longint l, h;
        if (!mon.known(c)) continue;
        mon.level(c, l, h);
        lo = min2(lo, l >>> 4);
        hi = max2(hi, h >>> 4);
      end
      if (value < lo || value > hi)
        fail($sformatf("CREDIT_LEVEL read in cycles %0d..%0d is %0d pJ, the credit model gives %0d..%0d", t0, t1,
                       value, lo, hi));
    endtask

    // LOOP_BUDGET against the applied budget range around the read
    task check_budget();
      bit [31:0] data;
      longint lo0, hi0, lo1, hi1;
      mon.budget(lo0, hi0);
      reg_read(REG_LOOP_BUDGET, data);
      mon.budget(lo1, hi1);
      if (longint'(data[15:0]) < min2(lo0, lo1) >>> 12 || longint'(data[15:0]) > max2(hi0, hi1) >>> 12)
        fail($sformatf("LOOP_BUDGET reads %0d mW in cycle %0d, the ramp model gives %0d..%0d", data[15:0], now(),
                       min2(lo0, lo1) >>> 12, max2(hi0, hi1) >>> 12));
    endtask

    // STATUS.CREDIT_IN_FORCE against the in-force range of the cycles the read can have sampled
    task check_in_force();
      bit [31:0] st;
      longint t0 = now(), t1;
      bit sure_on = 1'b1, sure_off = 1'b1;
      read_status(st);
      t1 = now();
      wait_cycles(2);
      for (longint c = t0; c <= t1 + 1; c++) begin
        if (!mon.known(c)) continue;
        if (!mon.in_lo[mon.ix(c)]) sure_on = 1'b0;
        if (mon.in_hi[mon.ix(c)]) sure_off = 1'b0;
      end
      in_force_reads++;
      if (sure_on && !st[STATUS_IN_FORCE]) fail($sformatf("STATUS.CREDIT_IN_FORCE reads 0 in cycles %0d..%0d, the credit is in force", t0, t1));
      if (sure_off && st[STATUS_IN_FORCE]) fail($sformatf("STATUS.CREDIT_IN_FORCE reads 1 in cycles %0d..%0d, the credit is out of force", t0, t1));
    endtask

    // Budget in mW as a share of the uncapped command power of the last span cycles
    function int budget_share(longint span, real share);
      real p = mon.mean_mw(now() - span, now() - 4);
      int b = int'(share * p);
      $display("INFO %s uncapped command power %0.1f mW over %0d cycles, budget %0d mW (%0.2f of it)", name, p, span,
               b, share);
      return b < 1 ? 1 : b;
    endfunction

    task counters_start();
      reg_read(REG_FORCED_PASSES, forced_start);
      reg_read(REG_THROTTLED_CYCLES, throttled_start);
    endtask

    // The closed passes are taken before FORCED_PASSES is read, and the traffic stops after
    task counters_end(output longint closed, output bit [31:0] forced_end, throttled_end);
      closed = mon.n_closed_pass;
      reg_read(REG_FORCED_PASSES, forced_end);
      reg_read(REG_THROTTLED_CYCLES, throttled_end);
      env.stop = 1'b1;
      wait_traffic();
    endtask

    // Result of the interval check over the whole run, with E_F at most W per forced pass. closed
    // is the count of passes with the permit 0 taken before FORCED_PASSES was read.
    function void close_bound(longint forced, longint closed);
      tq_energy_terms t;
      longint margin, w = mon.weight_max();
      if (mon.intervals_open == 0) begin
        fail("no interval had the credit in force, so the bound was never checked");
        return;
      end
      t = mon.terms(mon.worst_a, mon.worst_b);
      void'(mon.holds(t, forced, margin));
      $display("MEASURED %s energy_bound intervals_in_force=%0d worst %s, DEPTH=%0d pJ, 8W=%0d pJ, E_F<=%0d pJ, margin=%0.1f pJ",
               name, mon.intervals_open, t.image(), mon.depth, 8 * w, forced * w, real'(margin) / 16.0);
      t = mon.terms(mon.most_over_a, mon.most_over_b);
      $display("MEASURED %s largest_overrun=%0.1f pJ (E - refills/16 - E_U - E_M - E_X) over %s, D + 8W = %0.1f pJ",
               name, real'(mon.most_over) / 16.0, t.image(), real'(t.cap) / 16.0 + 8 * w);
      if (mon.worst_excess > 16 * forced * w) begin
        t = mon.terms(mon.worst_a, mon.worst_b);
        fail($sformatf("energy above the bound by %0.1f pJ over %s, 8W=%0d, E_F<=%0d",
                       real'(mon.worst_excess - 16 * forced * w) / 16.0, t.image(), 8 * w, forced * w));
      end
      $display("MEASURED %s permit decisions closed=%0d open=%0d unknown=%0d throttled_passes_with_permit_0=%0d",
               name, mon.n_decisions[PERMIT_CLOSED], mon.n_decisions[PERMIT_OPEN], mon.n_decisions[PERMIT_UNKNOWN],
               closed);
      if (closed > forced)
        fail($sformatf("%0d activates, reads and writes outside U and M passed with the credit permit 0, FORCED_PASSES rose by %0d",
                       closed, forced));
      if (mon.errors > 0) fail($sformatf("%0d credit monitor errors", mon.errors));
    endfunction

    // Energy of each bucket of decisions a..b against the ramped refill and the depth
    function void bucket_table(string label, longint a, longint b, longint forced);
      longint first[$], last[$];
      longint total = 0, refills = 0;
      int shown = 0;
      mon.bucket_spans(a, b, first, last);
      if (first.size() == 0) begin
        fail($sformatf("%s: no whole bucket to measure", label));
        return;
      end
      foreach (first[k]) begin
        tq_energy_terms t = mon.terms(first[k], last[k]);
        longint margin;
        total += t.energy;
        refills += t.refill;
        if (!t.in_force) continue;
        if (!mon.holds(t, forced, margin))
          fail($sformatf("%s bucket %0d: %s exceeds D + 8W + E_U + E_M + E_X + E_F by %0.1f pJ", label, k, t.image(),
                         -real'(margin) / 16.0));
        if (shown < 8 || k % 8 == 0) begin
          $display("MEASURED %s %s bucket=%0d decisions=%0d..%0d energy_pj=%0d ramped_refill_pj=%0.1f exempt_pj=%0d margin_pj=%0.1f",
                   name, label, k, first[k], last[k], t.energy, real'(t.refill) / 16.0, t.exempt, real'(margin) / 16.0);
          shown++;
        end
      end
      $display("MEASURED %s %s buckets=%0d energy_pj=%0d ramped_refill_pj=%0.1f", name, label, first.size(), total,
               real'(refills) / 16.0);
    endfunction
  endclass

  // BURST BOUND AT THE PORTS
  // Saturating demand on both subchannels with the budget pinned. The power cap is entered, left
  // while the credit is still in force, entered again, then an emergency fills the credit and is
  // released, and the cap is left for good.
  class test_credit_burst extends tq_credit_test;
    int budget, depth, step = 32;
    real share;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      share = seed % 2 == 1 ? 0.5 : 0.65;
      depth = seed % 2 == 1 ? 16384 : 8000;
    endfunction

    virtual task body();
      longint at, entry0, exit0, entry1, raise, released_at, exit1, full_seen = -1, full;
      longint lvl, closed;
      bit [31:0] forced_end, throttled_end;
      longint phase_start;
      start_pwr();
      start_monitor();

      // exempt, urgent and minimum-share passes stay small against the credit, and the starvation
      // guard is out of reach, so every term of the bound is measured
      program_credit(2000, 1200, 1400, 40000, 6000, depth, step, 1, 65535, 1);
      reg_write(REG_STARVE_BOUND, 32'hFFFF);
      reg_write(REG_EMER_ACT_LIMIT, 32'd1);
      reg_write(REG_EMER_COL_RATE, {16'd1, 16'd1});
      reg_write(REG_RAMP, {6'd0, 10'd512, 16'd4096});
      reg_commit();
      check_credit_cfg();
      traffic(64'd10_000_000);
      wait_cycles(4000);

      // the budget pinned well below the demand
      budget = budget_share(2048, share);
      program_credit(2000, 1200, 1400, 40000, 6000, depth, step, budget, budget, budget);
      mon.pin_request(budget);
      reg_commit();
      $display("INFO %s budget=%0d mW (refill %0d per cycle) depth=%0d pJ step=%0d mW per bucket peak=%0d",
               name, budget, refill_of(longint'(budget) << 12), mon.depth, mon.budget_step, mon.peak());
      counters_start();

      // entered
      phase_start = now();
      commit_mode(4'h4, entry0);
      wait_cycles(6000);
      check_level(lvl);
      check_in_force();
      expect_throttled(phase_start, "power cap");

      // left, with the credit still in force while the refill ramps
      commit_mode(4'h0, exit0);
      for (int k = 0; k < 6; k++) begin
        wait_cycles(250);
        check_level(lvl);
        check_in_force();
      end

      // entered again while in force: the credit keeps its level
      commit_mode(4'h4, entry1);
      wait_cycles(5000);

      // emergency until the credit reads full, then released
      pwr.emer.drive(1'b1);
      raise = pwr.emer.edge_cycle;
      // the budget is pinned, so the cap is known: the depth or 256 cycles of the refill
      full = mon.cap_of(refill_of(longint'(budget) << 12)) / 16;
      for (int k = 0; k < 200 && full_seen < 0; k++) begin
        check_level(lvl);
        if (lvl == full) full_seen = now();
        else wait_cycles(20);
      end
      if (full_seen < 0) fail($sformatf("the credit never read full (%0d pJ) under the emergency", full));
      wait_cycles(200);
      check_level(lvl);
      pwr.emer.drive(1'b0);
      released_at = pwr.emer.edge_cycle;
      $display("INFO %s emergency from cycle %0d, credit read full in %0d, released in %0d", name, raise, full_seen,
               released_at);
      wait_cycles(3000);

      // left for good: in force until the ramped refill reaches the peak
      commit_mode(4'h0, exit1);
      at = now();
      while (now() - at < 20000 && mon.in_hi[mon.ix(now())]) begin
        wait_cycles(200);
        check_in_force();
      end
      if (mon.in_hi[mon.ix(now())]) fail("the credit model never left force after the exit");
      wait_cycles(500);
      check_in_force();
      $display("MEASURED %s credit_in_force_reads=%0d", name, in_force_reads);

      counters_end(closed, forced_end, throttled_end);

      $display("MEASURED %s forced_passes=%0d throttled_cycles=%0d", name, forced_end - forced_start,
               throttled_end - throttled_start);
      close_bound(longint'(forced_end - forced_start), closed);
      report_burst(released_at);
      check_model();
    endtask

    task expect_throttled(longint from, string what);
      bit [31:0] now_count;
      reg_read(REG_THROTTLED_CYCLES, now_count);
      if ((now_count - throttled_start) * 4 < (now() - from))
        fail($sformatf("%s: only %0d throttled cycles in %0d, the demand did not exceed the budget", what,
                       now_count - throttled_start, now() - from));
    endtask

    // The burst after the release must use the depth, or the depth term was never exercised. Every
    // interval within 400 decisions of the pin edge is searched. The cap above the depth, 256
    // cycles of the refill, is exercised by the worst interval of the bound.
    function void report_burst(longint released_at);
      longint best = -(64'sd1 <<< 60), best_a = -1, best_b = -1;
      longint w = mon.weight_max();
      longint low = 0, low_at = released_at, run = 0;
      for (longint b = released_at; b < released_at + 400 && mon.known(b + 1); b++) begin
        int j = mon.ix(b);
        longint over;
        if (run < low) begin
          low = run;
          low_at = b;
        end
        run += 16 * (mon.e_all[j] - mon.e_urgent[j] - mon.e_share[j] - mon.e_exempt[j]) - mon.r_hi[j];
        over = run - low + mon.r_hi[j];
        if (over > best) begin
          best = over;
          best_a = low_at;
          best_b = b;
        end
      end
      $display("MEASURED %s release_burst overrun=%0.1f pJ over decisions %0d..%0d after the pin edge in %0d (D=%0.1f pJ, 8W=%0d pJ)",
               name, real'(best) / 16.0, best_a, best_b, released_at, real'(mon.cap_before(released_at)) / 16.0, 8 * w);
      if (best < 8 * longint'(mon.depth))
        fail($sformatf("the burst after the emergency release overran the refills by %0.1f pJ only, under half the depth of %0d pJ",
                       real'(best) / 16.0, mon.depth));
    endfunction
  endclass

  // FINDING E1: THE CREDIT RHYTHM AND A REPLAYED READ
  // Reads of 100 pJ and a refill of 25 pJ per cycle open the permit in 2 cycles of 8. Reads go to
  // rank 0 of subchannel 0, one per offer, so a read first left out in a closed phase is replayed
  // every 4 cycles into closed phases while younger reads to other banks pass.
  class test_credit_e1 extends tq_credit_test;
    int starve_bound = 128;
    tq_credit_starve starve;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      cfg.density = 1;
      cfg.p_write = 0;
      cfg.p_row_hit = 100;
      cfg.p_ap = 0;
      cfg.p_shuffle = 0;
      cfg.rank_mask = 1;
      starve_bound = seed % 2 == 1 ? 128 : 64;
    endfunction

    virtual task body();
      longint entry, measure_from, closed;
      bit [31:0] forced_end;
      start_pwr();
      start_monitor();
      starve = new(starve_bound + 8);
      mon.starve = starve;
      mon.credit_only = 1'b1;

      // 8 mW is a refill of 400, 25 pJ per cycle
      program_credit(100, 100, 100, 0, 0, 400, 16, 8, 8, 8);
      mon.pin_request(8);
      reg_write(REG_STARVE_BOUND, 32'(starve_bound));
      reg_commit();
      check_credit_cfg();
      $display("INFO %s refill=%0d per cycle, read weight 100 pJ, depth %0d pJ, STARVE_BOUND=%0d", name,
               refill_of(64'd8 << 12), mon.depth, starve_bound);

      // traffic on subchannel 0 only; subchannel 1 still refreshes
      traffic(64'd10_000_000);
      wait_cycles(1);
      env.sched[1].traffic_on = 1'b0;
      wait_cycles(3000);

      // the cap is entered with no reads in flight, so the credit fills to its cap and the model is exact
      drain(0, 4000);
      if (env.sched[0].pending()) fail("subchannel 0 did not drain before the cap was entered");
      commit_mode(4'h4, entry);
      wait_cycles(100);
      reg_read(REG_FORCED_PASSES, forced_start);
      measure_from = now();
      mon.n_closed_pass = 0;
      foreach (mon.n_decisions[k]) mon.n_decisions[k] = 0;
      env.sched[0].traffic_on = 1'b1;
      wait_cycles(20000);

      // drained, so no pass falls between the counts and the FORCED_PASSES read
      drain(0, 8000);
      wait_cycles(LATENCY + 2);
      closed = mon.n_closed_pass;
      reg_read(REG_FORCED_PASSES, forced_end);
      starve.close(now());
      if (env.sched[0].pending()) fail("subchannel 0 did not drain at the end");
      env.stop = 1'b1;
      wait_traffic();

      $display("INFO %s measured from cycle %0d to %0d", name, measure_from, now());
      report(longint'(forced_end - forced_start), closed);
      check_model();
    endtask

    // Traffic of subchannel s stopped, then up to most cycles for its queue and flight to empty
    task drain(int s, int most);
      int waited = 0;
      env.sched[s].traffic_on = 1'b0;
      while ((env.sched[s].pending() || env.sched[s].in_flight() > 0) && waited < most) begin
        wait_cycles(1);
        waited++;
      end
    endtask

    function void report(longint forced, longint closed);
      longint open = mon.n_decisions[PERMIT_OPEN], shut = mon.n_decisions[PERMIT_CLOSED];
      longint unknown = mon.n_decisions[PERMIT_UNKNOWN];
      $display("MEASURED %s permit decisions open=%0d closed=%0d unknown=%0d open_share=%0.3f", name, open, shut,
               unknown, open + shut > 0 ? real'(open) / real'(open + shut) : 0.0);
      $display("MEASURED %s reads_measured=%0d aliasing_cases=%0d forced_aliasing_cases=%0d worst_wait=%0d worst_aliasing_wait=%0d bound=%0d",
               name, starve.measured, starve.aliased, starve.aliased_forced, starve.worst_wait,
               starve.worst_alias_wait, starve.bound);
      $display("MEASURED %s forced_passes=%0d passes_with_permit_0=%0d (reads %0d) reads_left_out_with_permit_1=%0d",
               name, forced, closed, starve.closed_reads.size(), mon.n_open_left);
      errors += starve.errors;
      if (unknown > 0)
        fail($sformatf("the credit model lost track of the permit in %0d decisions, so the permit is not checked exactly",
                       unknown));
      if (starve.measured == 0) fail("no read was left out by the credit");
      if (starve.aliased == 0) fail("no read was left out in closed phases while younger reads to other banks passed");
      if (starve.aliased_forced == 0) fail("no aliasing read was forced");
      if (closed != forced)
        fail($sformatf("%0d activates and reads passed with the permit 0 outside U and M, FORCED_PASSES rose by %0d",
                       closed, forced));
      if (mon.errors > 0) fail($sformatf("%0d credit monitor errors", mon.errors));
    endfunction
  endclass

  // FINDING E2: NO RELEASE OF THE BACKLOG
  // With the queues full under the credit, the loss of every power source raises the request to
  // SAFE_BUDGET, and leaving the power cap raises it to full scale. The energy of every bucket must
  // follow the ramped refill plus the depth.
  class test_credit_e2 extends tq_credit_test;
    int bmin, bmax = 4000, safe, step = 16, stale = 256;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      longint entry, none_from, none_seen, exit_at, end_safe, end_exit, seen, closed;
      bit [31:0] est, forced_end, throttled_safe, throttled_end;
      start_pwr();
      start_monitor();

      // no estimation period completes, so losing the telemetry leaves no source
      program_credit(2000, 1200, 1400, 40000, 6000, 16384, step, 1, bmax, 1);
      reg_write(REG_EST_PERIOD, 32'hF_FFFF);
      reg_write(REG_PT_TIMING, {8'd0, 8'd16, 16'(stale)});
      reg_write(REG_STARVE_BOUND, 32'hFFFF);
      reg_commit();
      check_credit_cfg();
      pwr.telem.enabled = 1'b1;
      wait_status("PWR_SRC telemetry", 32'hC, 32'h0, 6000, seen);
      reg_read(REG_EST_POWER, est);
      if (est[15:0] != 0) fail("an estimation period completed, so SRC_NONE cannot be reached");
      traffic(64'd10_000_000);
      wait_cycles(3000);

      // BUDGET_MIN and SAFE_BUDGET well below the demand, so both ramps bind
      bmin = budget_share(2048, 0.25);
      safe = budget_share(2048, 0.6);
      program_credit(2000, 1200, 1400, 40000, 6000, 16384, step, bmin, bmax, safe);
      reg_commit();

      // entry from an estimate of 0: the budget starts at BUDGET_MIN
      mon.pin_request(mon.budget_min);
      counters_start();
      commit_mode(4'h4, entry);
      wait_cycles(3000);
      check_budget();
      check_in_force();

      // telemetry lost: SAFE_BUDGET from STALE + 2 cycles after the last strobe
      pwr.telem.enabled = 1'b0;
      none_from = pwr.telem.last_strobe + stale;
      if (none_from <= now()) fail("the last strobe is too old to place the switch to SRC_NONE");
      mon.none_lo = none_from;
      wait_status("PWR_SRC none", 32'hC, 32'h8, stale + 2000, none_seen);
      if (none_seen >= 0) mon.none_hi = none_seen;
      $display("INFO %s telemetry lost after the strobe of cycle %0d, SRC_NONE seen by cycle %0d", name,
               pwr.telem.last_strobe, none_seen);
      for (int k = 0; k < 30; k++) begin
        wait_cycles(150);
        check_budget();
      end
      end_safe = now() - 2;
      wait_status("PWR_SRC still none", 32'hC, 32'h8, 100, seen);
      reg_read(REG_THROTTLED_CYCLES, throttled_safe);

      // the power cap left under the same backlog
      commit_mode(4'h0, exit_at);
      for (int k = 0; k < 200 && mon.in_hi[mon.ix(now())]; k++) begin
        wait_cycles(150);
        check_budget();
        check_in_force();
      end
      if (mon.in_hi[mon.ix(now())]) fail("the credit model never left force after the exit");
      end_exit = now() - 2;
      wait_cycles(300);
      check_in_force();
      reg_read(REG_EST_POWER, est);
      if (est[15:0] != 0) fail("an estimation period completed during the run, so the source was not SRC_NONE throughout");

      counters_end(closed, forced_end, throttled_end);

      $display("MEASURED %s forced_passes=%0d throttled_cycles=%0d of %0d under the cap and the safe level, %0d after the exit, credit_in_force_reads=%0d",
               name, forced_end - forced_start, throttled_safe - throttled_start, end_safe - entry,
               throttled_end - throttled_safe, in_force_reads);
      if ((throttled_safe - throttled_start) * 2 < end_safe - entry)
        fail("the credit throttled in under half of the cycles before the exit, so the backlog was never full");
      bucket_table("safe_level", none_from, end_safe, longint'(forced_end - forced_start));
      bucket_table("exit", exit_at, end_exit, longint'(forced_end - forced_start));
      close_bound(longint'(forced_end - forced_start), closed);
      check_model();
    endtask
  endclass

  // SATURATION OF THE CREDITS
  // Odd seeds: TREFI 65535 and a DRAM that allows no pull-in, so the scheduler never has room for
  // a refresh and every rank stays urgent from reset. MODE 6 with RD_CAP and WR_CAP at rate 1 and
  // depth 2, the budget between 0 and 1 mW, PWR_LIMIT 1 and STARVE_BOUND 16. Subchannel 0 gets
  // reads only and subchannel 1 writes only, to rank 0, up to one a cycle each and all exempt: they
  // take the energy credit to -2^27 and the read credit of subchannel 0 to -2^23. Even seeds: the
  // power cap alone under full traffic with STARVE_BOUND 64 and MIN_SHARE 4, at a budget of 0 mW
  // until forced, minimum-share and exempt passes take the energy credit to -2^27, then at 300 mW,
  // where it climbs slowly, then at 3000 mW until it permits passes again, so that intervals from
  // the saturation to permitted passes are checked too.
  // The bound checkers count the cycles at saturation and check every interval, and the monitor
  // checks the energy bound at the ports over every interval.
  class test_credit_saturate extends tq_credit_test;
    localparam longint LEVEL_FLOOR = CREDIT_FLOOR >>> 4;  // CREDIT_LEVEL at saturation, pJ
    localparam int CAS_FLOOR = -(1 << 23);
    longint limit = 50000;                   // cycles after the entry
    longint poll = 500;
    longint energy_at = -1;                  // first CREDIT_LEVEL read at the saturation value
    longint cas_at = -1;                     // first poll with the read credit of subchannel 0 saturated

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      if (seed % 2 == 1) begin
        // no refresh falls due in the run and none may be pulled in
        cfg.trefi_cycles = 65535;
        foreach (cfg.ref_offset[s, r]) cfg.ref_offset[s][r] = 65000;
        cfg.dram_pullin = 0;
        cfg.p_ref_early = 0;
        cfg.rfm_after = 0;
        cfg.p_row_hit = 100;
        cfg.p_ap = 0;
        cfg.p_wrp = 0;
        cfg.rank_mask = 1;  // no rank switch between column commands
      end
    endfunction

    virtual task body();
      if (seed % 2 == 1) urgent_run();
      else share_run();
    endtask

    // Subchannel 0 draws reads only and subchannel 1 writes only
    function void split_traffic();
      tq_cmd_cfg c1;
      cfg.p_write = 0;
      c1 = new cfg;
      c1.p_write = 100;
      env.sched[1].cfg = c1;
    endfunction

    // CREDIT_LEVEL against the monitor, and the first read at the saturation value
    task poll_level();
      longint lvl;
      check_level(lvl);
      if (lvl == LEVEL_FLOOR && energy_at < 0) begin
        energy_at = now();
        $display("INFO %s CREDIT_LEVEL reads %0d pJ, the saturation value, in cycle %0d", name, lvl, now());
      end
    endtask

    // The read credit of subchannel 0 in the environment's credit model, which follows the
    // block's passes
    function bit cas_saturated();
      return env.model.cas.credit[0][0][0] == CAS_FLOOR;
    endfunction

    task urgent_run();
      longint entry, closed;
      bit [31:0] forced_end, throttled_end;
      start_pwr();
      start_monitor();
      split_traffic();
      program_credit(2000, 1200, 1400, 40000, 6000, 16384, 16, 0, 1, 1);
      reg_write(REG_EST_PERIOD, 32'hF_FFFF);  // no source, so the budget request is SAFE_BUDGET
      reg_write(REG_REF_CFG0, {8'h0, 4'd4, 4'd4, 16'hFFFF});
      for (int s = 0; s < NUM_SUBCH; s++) begin
        reg_write(REG_RD_CAP0 + 12'(4 * s), {6'd0, 10'd2, 16'd1});
        reg_write(REG_WR_CAP0 + 12'(4 * s), {6'd0, 10'd2, 16'd1});
      end
      reg_write(REG_PWR_LIMIT, 32'd1);
      reg_write(REG_STARVE_BOUND, 32'd16);
      reg_commit();
      check_credit_cfg();
      // the entry budget is BUDGET_MIN, the request SAFE_BUDGET of 1 mW
      mon.pin_request(1);
      mon.entry_lo = 0;
      traffic(64'd10_000_000);
      counters_start();
      commit_mode(4'h6, entry);
      while (now() - entry < limit && (energy_at < 0 || cas_at < 0)) begin
        wait_cycles(int'(poll));
        poll_level();
        if (cas_at < 0 && cas_saturated()) begin
          cas_at = now();
          $display("INFO %s read credit of subchannel 0 at %0d by cycle %0d, write credit of subchannel 1 at %0d",
                   name, CAS_FLOOR, now(), env.model.cas.credit[1][1][0]);
        end
      end
      // on at the saturation values for a while
      wait_cycles(1000);
      poll_level();
      counters_end(closed, forced_end, throttled_end);
      report_saturation(entry, longint'(forced_end - forced_start), closed);
      $display("MEASURED %s read credit of subchannel 0 %0d, write credit of subchannel 1 %0d at the end", name,
               env.model.cas.credit[0][0][0], env.model.cas.credit[1][1][0]);
      if (cas_at < 0 || env.model.cas.saturated == 0)
        fail($sformatf("the read credit of subchannel 0 did not reach %0d within %0d cycles", CAS_FLOOR, limit));
    endtask

    task share_run();
      longint entry, closed, lvl, low, open_at = -1, open_before;
      bit [31:0] forced_end, throttled_end;
      start_pwr();
      start_monitor();
      program_credit(2000, 1200, 1400, 40000, 6000, 16384, 4095, 0, 0, 0);
      reg_write(REG_EST_PERIOD, 32'hF_FFFF);  // no source, so the budget request is SAFE_BUDGET
      reg_write(REG_STARVE_BOUND, 32'd64);
      reg_write(REG_MIN_SHARE, 32'd4);
      reg_commit();
      check_credit_cfg();
      mon.pin_request(0);
      traffic(64'd10_000_000);
      counters_start();
      commit_mode(4'h4, entry);
      while (now() - entry < limit && energy_at < 0) begin
        wait_cycles(int'(poll));
        poll_level();
      end
      wait_cycles(1000);
      poll_level();

      // 300 mW: the credit climbs from the saturation value
      pin_change(0, 300);
      check_level(low);
      for (int k = 0; k < 4; k++) begin
        wait_cycles(int'(poll));
        check_level(lvl);
      end
      $display("INFO %s CREDIT_LEVEL %0d pJ at 300 mW, %0d pJ by cycle %0d", name, low, lvl, now());
      if (energy_at >= 0 && lvl <= low) fail("the credit did not climb from its saturation value at 300 mW");

      // 3000 mW: the credit reaches zero and permits passes again
      pin_change(300, 3000);
      open_before = mon.n_decisions[PERMIT_OPEN];
      for (int k = 0; k < 40 && open_at < 0; k++) begin
        wait_cycles(int'(poll) / 2);
        check_level(lvl);
        if (lvl >= 0) open_at = now();
      end
      wait_cycles(2000);
      $display("INFO %s CREDIT_LEVEL read 0 pJ or more from cycle %0d at 3000 mW, %0d decisions with the permit 1 since",
               name, open_at, mon.n_decisions[PERMIT_OPEN] - open_before);
      if (open_at < 0) fail("the credit never read 0 or more at 3000 mW after its saturation");
      counters_end(closed, forced_end, throttled_end);
      report_saturation(entry, longint'(forced_end - forced_start), closed);
    endtask

    // The budget pinned at mw by the next commit, from from_mw. The monitor's request changes
    // between the first write and the end of the commit: at once for the upper trajectory and at
    // the end for the lower one, through the switch to the safe level that it models for a lost
    // source (the source is none throughout, so SAFE_BUDGET is the request).
    task pin_change(int from_mw, int mw);
      mon.u_value = longint'(from_mw) << 12;
      mon.none_lo = -1;
      mon.none_hi = -1;
      mon.safe_budget = mw;
      mon.none_lo = now();
      reg_write(REG_PI_LIMITS, {16'(mw), 16'(mw)});
      reg_write(REG_PI_CFG, {16'(mw), 16'd500});
      reg_commit();
      mon.none_hi = now();
      mon.budget_min = mw;
      mon.budget_max = mw;
    endtask

    function void report_saturation(longint entry, longint forced, longint closed);
      $display("MEASURED %s entry=%0d energy_credit_saturated_read=%0d column_credits_saturated=%0d model_column_saturated_updates=%0d monitor_floor_cycles=%0d forced_passes=%0d",
               name, entry, energy_at, cas_at, env.model.cas.saturated, mon.floor_cycles, forced);
      if (energy_at < 0)
        fail($sformatf("CREDIT_LEVEL never read the saturation value %0d pJ within %0d cycles of the entry", LEVEL_FLOOR,
                       limit));
      close_bound(forced, closed);
      check_model();
    endfunction
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_credit_burst t1;
    test_credit_e1 t2;
    test_credit_e2 t3;
    test_credit_saturate t4;
    case (name)
      "credit_burst": begin t1 = new(name, vif, avif, seed); return t1; end
      "credit_e1": begin t2 = new(name, vif, avif, seed); return t2; end
      "credit_e2": begin t3 = new(name, vif, avif, seed); return t3; end
      "credit_saturate": begin t4 = new(name, vif, avif, seed); return t4; end
      default: return null;
    endcase
  endfunction
endpackage
