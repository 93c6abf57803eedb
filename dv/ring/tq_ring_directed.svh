// DIRECTED RING SET-UP
// Twelve 10 W bases, lenders stop at 5 W and borrowers at 5 W more. Hop latencies are drawn from
// the seed, with no loss or extra delay unless a test asks for it.
class tq_ring_directed extends tq_ring_test;
  localparam int BASE = 10000;
  localparam int IDLE = 3000;    // a lender's demand
  localparam int CAPPED = 16000; // a borrower's demand
  localparam int NEUTRAL = 9800; // neither lends nor wants

  int master_unit;
  int round;
  int lease;

  function new(string name, int seed);
    super.new(name, seed);
    master_unit = 3;
  endfunction

  virtual function void configure();
    worst = 0;
    foreach (latency[i]) begin
      latency[i] = $urandom_range(8, 1);
      worst = max2(worst, latency[i]);
    end
    round = round_for(8);
    lease = 3 * round;
    foreach (cfg0[i]) begin
      cfg0[i].pwr_limit = BASE;
      cfg0[i].floor = 5000;
      cfg0[i].max_borrow = 5000;
      cfg0[i].master = (i == master_unit);
      cfg0[i].enable = 0;
      demand0[i] = NEUTRAL;
    end
    set_timing(round, lease);
  endfunction

  // Pooling is enabled once every unit has left rejoin and its channel has settled at its base
  task automatic bring_up();
    bit rejoined = 0;
    while (!rejoined) begin
      tick();
      rejoined = 1;
      foreach (ring.model[i]) rejoined &= !ring.model[i].rejoin;
    end
    tick(2 * 160);
    for (int i = 0; i < NUM_UNITS; i++) enable(i, 1);
    tick(2);
  endtask

  function bit loan_held(tq_ring r, int lender, int borrower, int amount);
    return r.model[lender].lent == amount && r.model[borrower].borrowed == amount;
  endfunction

  // Runs until the lenders lend the amount each and the borrowers hold it, less what a neutral
  // unit may keep after a reset (its first period after rejoin is measured at the floor)
  task automatic wait_loans(int lenders[$], int borrowers[$], int amount, int rounds);
    int deadline = ring.cycle + rounds * round + lease + 2 * round;
    bit done = 0;
    while (!done && ring.cycle < deadline) begin
      tick();
      done = 1;
      foreach (lenders[i]) done &= ring.model[lenders[i]].lent == amount;
      foreach (borrowers[i]) done &= ring.model[borrowers[i]].borrowed >= amount - 500;
    end
    check(done, $sformatf("loans of %0d mW not in place after %0d rounds:%s", amount, rounds,
                          loans_str()));
  endtask

  function string loans_str();
    string s = "";
    foreach (ring.model[i])
      s = {s, $sformatf(" %0d:E%0d/B%0d/Lt%0d%s", i, ring.e_of(i), ring.model[i].borrowed,
                        ring.model[i].lent, ring.model[i].rejoin ? "/rejoin" : "")};
    return s;
  endfunction

  // Runs until the unit takes a token
  task automatic wait_take(int unit, int limit);
    int deadline = ring.cycle + limit;
    while (ring.cycle < deadline) begin
      tick();
      if (ring.model[unit].last_take == ring.cycle - 1) return;
    end
    check(0, $sformatf("unit %0d took no token in %0d cycles", unit, limit));
  endtask

  function void report_shadow(string what);
    check(shadow.over_cycles > 0,
          $sformatf("the plan (%s) keeps the sum, so this case does not show the finding", what));
    if (shadow.over_cycles > 0)
      $display("%s: plan as first written (%s): sum %0d mW against %0d mW in cycle %0d, over in %0d cycles",
               name, what, shadow.first_over_sum, shadow.first_over_base, shadow.first_over,
               shadow.over_cycles);
  endfunction
endclass

// B1: A LENDER DISABLED WHILE ITS LOAN IS HELD
// On the plan as first written the disable returns unit 0 to its base at once, while unit 6 keeps
// the 5 W it borrowed, so the limits add up to 125 W against 120 W for as long as the token comes.
class tq_ring_b1_disable extends tq_ring_directed;
  int     plan_cycle;
  int     plan_e0;
  int     spec_e0;

  function new(int seed);
    super.new("ring_b1_disable", seed);
    shadow_plan = PLAN_DISABLE_RETURN;
    plan_cycle = -1;
  endfunction

  virtual function void configure();
    super.configure();
    demand0[0] = IDLE;
    demand0[6] = CAPPED;
  endfunction

  virtual function void check_cycle();
    // The state shows E a cycle late, so the first cycle over is read in the cycle after it
    if (plan_cycle < 0 && shadow.first_over >= 0 && ring.cycle > shadow.first_over) begin
      plan_cycle = shadow.first_over;
      plan_e0 = shadow.pred[0].e;
      spec_e0 = ring.seen[0].e;
    end
  endfunction

  virtual task body();
    int from;
    int paid;
    bring_up();
    wait_loans('{0}, '{6}, 5000, 40);
    wait_take(9, 4 * round);
    from = ring.cycle;
    shadow.set_plan(shadow_plan);
    enable(0, 0);

    // The drain keeps E until the loan is back, then the unit is at its base
    tick(3);
    check(ring.model[0].is_drain(ring.cfg[0]) && ring.e_of(0) == 5000,
          $sformatf("unit 0 is not draining at 5000 mW after the disable (E %0d)", ring.e_of(0)));
    paid = -1;
    while (ring.cycle - from < 40 * round) begin
      tick();
      if (ring.model[0].lent == 0 && !ring.model[0].is_drain(ring.cfg[0])) begin
        paid = ring.cycle - from;
        break;
      end
    end
    check(paid >= 0, "unit 0 still draining 40 rounds after its disable");
    tick(2 * round);
    check(ring.e_of(0) == BASE && ring.model[6].borrowed == 0,
          $sformatf("after the drain E0 %0d and B6 %0d, expected %0d and 0", ring.e_of(0),
                    ring.model[6].borrowed, BASE));
    $display("%s: figure: recall of a disabled lender paid in %0d cycles (%0d rounds of POOL_ROUND %0d)",
             name, paid, (paid + round - 1) / round, round);

    report_shadow("a disable returns to the base at once");
    if (plan_cycle >= 0) begin
      check(spec_e0 != plan_e0, $sformatf("the DUT's E0 %0d equals the plan's in cycle %0d", spec_e0,
                                          plan_cycle));
      $display("%s: in cycle %0d the plan has E0 %0d, the DUT %0d", name, plan_cycle, plan_e0, spec_e0);
    end
  endtask
endclass

// B1: TOKEN LOST JUST AFTER A LENDER
// The first loss is just after the lender, so the lender saw the token last. The second is just
// after the borrower, half a round after the lender's last visit. On the plan as first written the
// lender restores at its lease, which then ends before the borrower's, and the sum is over by the
// loan until the borrower's lease ends. The plan variant is switched on at the second loss, so up
// to there both rings agree.
class tq_ring_b1_loss extends tq_ring_directed;
  // Phase of each ring, 0 loan, 1 lost after the lender, 2 loan again, 3 lost after the borrower
  int     phase[2];
  int     lost_at[2];
  int     last_visit[NUM_UNITS];
  int     plan_cycle;
  int     plan_e0;
  int     spec_e0;

  function new(int seed);
    super.new("ring_b1_loss", seed);
    shadow_plan = PLAN_LEASE;
    plan_cycle = -1;
  endfunction

  virtual function void configure();
    super.configure();
    demand0[0] = IDLE;
    demand0[6] = CAPPED;
  endfunction

  function void step_ring(tq_ring r, int k);
    int unit;
    if (phase[k] == 1 && r.model[master_unit].last_issue > lost_at[k]) phase[k] = 2;
    if (phase[k] != 0 && phase[k] != 2) return;
    unit = (phase[k] == 0) ? 0 : 6;
    if (!loan_held(r, 0, 6, 5000) || r.model[unit].last_take != r.cycle) return;
    // The token leaves the unit three cycles after it was taken
    r.lose_token(unit, r.cycle + 1);
    lost_at[k] = r.cycle + 3;
    if (k == 0) foreach (last_visit[i]) last_visit[i] = r.model[i].last_take;
    if (k == 1 && phase[k] == 2) r.set_plan(shadow_plan);
    phase[k]++;
  endfunction

  virtual function void check_cycle();
    step_ring(ring, 0);
    step_ring(shadow, 1);
    // The state shows E a cycle late, so the first cycle over is read in the cycle after it
    if (plan_cycle < 0 && shadow.first_over >= 0 && ring.cycle > shadow.first_over) begin
      plan_cycle = shadow.first_over;
      plan_e0 = shadow.pred[0].e;
      spec_e0 = ring.seen[0].e;
    end
  endfunction

  // After a loss the borrower drops, the lender restores and the master issues a new token
  task automatic after_loss(int loss);
    int lost = lost_at[0];
    int x0 = last_visit[0];
    int x6 = last_visit[6];
    int xm = last_visit[master_unit];
    int back = -1;
    int issues_before = ring.model[master_unit].issues;
    while (ring.model[master_unit].issues == issues_before && ring.cycle - lost < lease + 4 * round) begin
      tick();
      if (back < 0 && ring.all_at_base()) back = ring.cycle - lost;
    end
    check(ring.model[master_unit].issues > issues_before, "no new token after the loss");
    // Q is 0 in the cycle after a visit is taken, so a time T on Q is reached T + 1 after it
    check(ring.model[6].last_expiry == x6 + 1 + lease,
          $sformatf("borrower's lease ended in cycle %0d, expected %0d (last visit %0d + 1 + POOL_LEASE)",
                    ring.model[6].last_expiry, x6 + 1 + lease, x6));
    check(ring.model[0].last_restore == x0 + 1 + lease + round,
          $sformatf("lender restored in cycle %0d, expected %0d (last visit %0d + 1 + POOL_LEASE + POOL_ROUND)",
                    ring.model[0].last_restore, x0 + 1 + lease + round, x0));
    check(ring.model[6].last_expiry < ring.model[0].last_restore,
          "the lender restored before the borrower dropped its loan");
    check(ring.model[master_unit].last_issue == xm + 1 + lease + 2 * round,
          $sformatf("new token in cycle %0d, expected the master's last visit %0d + 1 + POOL_LEASE + 2 x POOL_ROUND",
                    ring.model[master_unit].last_issue, xm));
    check(back >= 0 && back <= ring.model[master_unit].last_issue - lost,
          "not every unit was at its base when the new token was issued");
    $display("%s: loss %0d in cycle %0d: last visits lender %0d, borrower %0d, master %0d; borrower drops in %0d, lender restores in %0d, new token in %0d",
             name, loss, lost, x0, x6, xm, ring.model[6].last_expiry, ring.model[0].last_restore,
             ring.model[master_unit].last_issue);
    $display("%s: figure: every unit at its base %0d cycles after loss %0d, new token %0d cycles after it (POOL_LEASE %0d, POOL_ROUND %0d)",
             name, back, loss, ring.model[master_unit].last_issue - lost, lease, round);
  endtask

  virtual task body();
    bring_up();
    foreach (phase[k]) phase[k] = 0;
    while (phase[0] < 1 && ring.cycle < 80 * round) tick();
    check(phase[0] == 1, "loan not in place");
    after_loss(1);
    check(last_visit[0] > last_visit[6], "the lender did not see the token last in the first loss");
    while (phase[0] < 3 && ring.cycle < 300 * round) tick();
    check(phase[0] == 3, "loan not in place again after the new token");
    check(last_visit[0] < last_visit[6], "the borrower did not see the token last in the second loss");
    after_loss(2);
    tick(2 * round);
    report_shadow("lenders restore at the lease, the master waits one round");
    if (plan_cycle >= 0) begin
      check(spec_e0 != plan_e0, $sformatf("the DUT's E0 %0d equals the plan's in cycle %0d", spec_e0,
                                          plan_cycle));
      $display("%s: in cycle %0d the plan has E0 %0d, the DUT %0d", name, plan_cycle, plan_e0, spec_e0);
    end
  endtask
endclass

// B2: THE LOAD MOVES TO THE LENDERS
// On the plan as first written a bound lender takes its budget back only from free budget. With
// all twelve channels bound the token stays empty, so units 0 to 5 stay at half their base.
class tq_ring_b2_move extends tq_ring_directed;
  function new(int seed);
    super.new("ring_b2_move", seed);
    shadow_plan = PLAN_NO_RECALL;
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 6; i++) demand0[i] = IDLE;
    for (int i = 6; i < 12; i++) demand0[i] = CAPPED;
  endfunction

  virtual task body();
    int from;
    int paid = -1;
    bit all_bound;
    bring_up();
    wait_loans('{0, 1, 2, 3, 4, 5}, '{6, 7, 8, 9, 10, 11}, 5000, 60);
    shadow.set_plan(shadow_plan);
    for (int i = 0; i < 6; i++) demand(i, CAPPED);
    from = ring.cycle;
    while (ring.cycle - from < 100 * round) begin
      bit back = 1;
      tick();
      for (int i = 0; i < 6; i++) back &= ring.e_of(i) == BASE && ring.model[i].lent == 0;
      if (back) begin
        paid = ring.cycle - from;
        break;
      end
    end
    check(paid >= 0, "units 0 to 5 not back at their base 100 rounds after the load moved");
    tick(4 * round);
    all_bound = 1;
    foreach (ring.power[i]) all_bound &= ring.power[i].bound;
    check(all_bound, "not all twelve channels are bound");
    for (int i = 0; i < NUM_UNITS; i++)
      check(ring.e_of(i) == BASE, $sformatf("unit %0d at %0d mW, not its base", i, ring.e_of(i)));
    $display("%s: figure: recall of 6 x 5000 mW paid in %0d cycles (%0d rounds of POOL_ROUND %0d)", name,
             paid, (paid + round - 1) / round, round);

    // The plan leaves the lenders at half their base for good
    begin
      int stuck = 0;
      for (int i = 0; i < 6; i++) if (shadow.e_of(i) < BASE) stuck++;
      check(stuck > 0, "the plan without a recall brought units 0 to 5 back as well");
      $display("%s: plan as first written (no recall): %0d of units 0 to 5 below their base %0d cycles after the load moved (unit 0 at %0d mW), the DUT has all at %0d mW",
               name, stuck, ring.cycle - from, shadow.e_of(0), BASE);
      for (int i = 0; i < 6; i++)
        check(ring.seen[i].e != shadow.pred[i].e || shadow.e_of(i) == BASE,
              $sformatf("unit %0d: the DUT's E equals the plan's", i));
    end
  endtask
endclass

// B2: A BASE WRITTEN BELOW WHAT IS LENT
// On the plan as first written nothing calls the loan back, so E stays negative for good.
class tq_ring_b2_base extends tq_ring_directed;
  function new(int seed);
    super.new("ring_b2_base", seed);
    shadow_plan = PLAN_NO_RECALL;
  endfunction

  virtual function void configure();
    super.configure();
    demand0[0] = IDLE;
    demand0[6] = CAPPED;
  endfunction

  virtual task body();
    pool_cfg_t c;
    int from;
    int paid = -1;
    bit negative_seen = 0;
    bring_up();
    wait_loans('{0}, '{6}, 5000, 40);

    // Base 3 W and floor 2 W on an idle channel: E = 3000 - 5000
    shadow.set_plan(shadow_plan);
    demand(0, 0);
    c = ring.cfg[0];
    c.pwr_limit = 3000;
    c.floor = 2000;
    write_cfg(0, c);
    from = ring.cycle;
    while (ring.cycle - from < 60 * round) begin
      tick();
      // The limit and the state both show E of the cycle before
      if (ring.seen[0].e < 0) begin
        negative_seen = 1;
        check(ring.seen[0].limit == 0, $sformatf("limit %0d with E %0d on the state",
                                                 ring.seen[0].limit, ring.seen[0].e));
      end
      if (negative_seen && ring.e_of(0) == 2000) begin
        paid = ring.cycle - from;
        break;
      end
    end
    check(negative_seen, "E never went negative after the base write");
    check(paid >= 0, $sformatf("E0 at %0d mW, not back at the floor of 2000 mW", ring.e_of(0)));
    tick(4 * round);
    check(ring.e_of(0) == 2000 && ring.model[0].lent == 1000,
          $sformatf("E0 %0d and Lt0 %0d, expected the floor 2000 with 1000 still lent", ring.e_of(0),
                    ring.model[0].lent));
    $display("%s: figure: recall of a short lender (E -2000 mW to the floor 2000 mW) paid in %0d cycles",
             name, paid);
    check(shadow.e_of(0) < 0, $sformatf("the plan without a recall brought E0 back to %0d",
                                        shadow.e_of(0)));
    $display("%s: plan as first written (no recall): E0 stays at %0d mW, the DUT is at %0d mW", name,
             shadow.e_of(0), ring.e_of(0));

    // The stated exception: a reset of a short instance is over by at most its shortfall
    c = ring.cfg[0];
    c.pwr_limit = 500;
    write_cfg(0, c);
    tick(3);
    check(ring.model[0].is_short(ring.cfg[0]), "unit 0 is not short after the base write to 500 mW");
    begin
      int shortfall = ring.cfg[0].floor - ring.e_of(0);
      ring.reset_unit(0, 2);
      tick(lease + 4 * round);
      check(ring.short_resets == 1, "the short reset was not seen");
      check(ring.excess_seen > 0 && ring.excess_seen <= shortfall,
            $sformatf("excess %0d mW after the reset of a short unit, stated bound %0d mW",
                      ring.excess_seen, shortfall));
      $display("%s: reset of a short unit: sum over by %0d mW at most, within its shortfall of %0d mW",
               name, ring.excess_seen, shortfall);
    end
  endtask
endclass

// RESET OF THE MASTER
class tq_ring_master_reset extends tq_ring_directed;
  function new(int seed);
    super.new("ring_master_reset", seed);
  endfunction

  virtual function void configure();
    super.configure();
    foreach (cfg0[i]) begin
      cfg0[i].floor = 0;
      cfg0[i].max_borrow = 4000;
      demand0[i] = 2000;
    end
    demand0[0] = CAPPED;
  endfunction

  task automatic master_reset(bit in_visit);
    int issue_before;
    int deadline;
    if (in_visit) begin
      deadline = ring.cycle + 4 * round;
      while (!ring.model[master_unit].in_visit() && ring.cycle < deadline) tick();
      check(ring.model[master_unit].in_visit(), "the master never visited a token");
    end
    issue_before = ring.model[master_unit].issues;
    ring.reset_unit(master_unit, 3);
    tick(4);
    deadline = ring.cycle + lease + 4 * round;
    while (ring.model[master_unit].issues == issue_before && ring.cycle < deadline) begin
      tick();
      if (ring.model[master_unit].issues == issue_before)
        check(ring.model[master_unit].rejoin, "the master left rejoin before its first issue");
    end
    check(ring.model[master_unit].issues > issue_before, "no token after the master reset");
    check(ring.model[master_unit].last_issue - ring.model[master_unit].last_reset_end == lease + 2 * round,
          $sformatf("first issue %0d cycles after the reset, expected POOL_LEASE + 2 x POOL_ROUND = %0d",
                    ring.model[master_unit].last_issue - ring.model[master_unit].last_reset_end,
                    lease + 2 * round));
    check(ring.total_lent() == 0 && ring.total_borrowed() == 0,
          "a loan of the old token is still held when the new token is issued");
    $display("%s: master reset%s: first issue %0d cycles after the reset", name,
             in_visit ? " in a visit" : "", ring.model[master_unit].last_issue -
             ring.model[master_unit].last_reset_end);
  endtask

  virtual task body();
    int first_issue;
    int visits_before;
    int deadline;
    bring_up();
    // A capped channel borrows from eleven idle peers
    while (ring.model[master_unit].issues == 0) tick();
    first_issue = ring.cycle;
    visits_before = ring.model[0].takes;
    deadline = ring.cycle + 60 * round;
    while (ring.model[0].borrowed < 4000 && ring.cycle < deadline) tick();
    check(ring.model[0].borrowed == 4000, "unit 0 did not reach POOL_MAX_BORROW");
    $display("%s: figure: a capped channel takes its maximum borrow of 4000 mW from eleven idle peers in %0d rounds (%0d cycles, POOL_STEP 250)",
             name, ring.model[0].takes - visits_before, ring.cycle - first_issue);

    tick(2 * round);
    master_reset(0);
    deadline = ring.cycle + 60 * round;
    while (ring.model[0].borrowed < 4000 && ring.cycle < deadline) tick();
    check(ring.model[0].borrowed == 4000, "unit 0 did not borrow again after the master reset");
    master_reset(1);
    tick(20 * round);
    check(ring.model[0].borrowed > 0, "no pooling after the second master reset");
    move_master(0);
    move_master(3);
  endtask

  // Moves the master with a live token; the new master drops it and issues its own
  task automatic move_master(int to);
    int from = ring.active_master();
    int issues_before = ring.model[to].issues;
    int became;
    int deadline;
    wait_loans('{}, '{0}, 4000, 60);
    master(from, 0);
    tick(4);
    master(to, 1);
    while (!(ring.cfg[to].master && ring.cfg[to].enable)) tick();
    became = ring.cycle;
    deadline = ring.cycle + lease + 4 * round;
    while (ring.model[to].issues == issues_before && ring.cycle < deadline) tick();
    check(ring.model[to].issues > issues_before, $sformatf("unit %0d issued no token as the new master", to));
    // Q is 0 in the cycle after the unit becomes the active master
    check(ring.model[to].last_issue == became + 1 + lease + 2 * round,
          $sformatf("new master's first issue %0d cycles after it became master, expected 1 + POOL_LEASE + 2 x POOL_ROUND",
                    ring.model[to].last_issue - became));
    check(ring.total_lent() == 0 && ring.total_borrowed() == 0,
          "a loan of the old token is still held when the new master issues");
    $display("%s: master moved from unit %0d to unit %0d with the token on the ring: first issue %0d cycles later",
             name, from, to, ring.model[to].last_issue - became);
    master_unit = to;
  endtask
endclass

// RESETS OF OTHER UNITS
class tq_ring_unit_reset extends tq_ring_directed;
  function new(int seed);
    super.new("ring_unit_reset", seed);
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 3; i++) demand0[i] = IDLE;
    for (int i = 6; i < 9; i++) demand0[i] = CAPPED;
  endfunction

  // A reset unit drops its first token and leaves rejoin with the second, the new one
  task automatic reset_and_rejoin(int unit, int cycles, bit in_visit);
    int drops_before = ring.model[unit].rejoin_drops;
    int issues_before = ring.model[master_unit].issues;
    int deadline = ring.cycle + 4 * round;
    if (in_visit) begin
      while (!ring.model[unit].in_visit() && ring.cycle < deadline) tick();
      check(ring.model[unit].in_visit(), $sformatf("unit %0d never visited a token", unit));
    end
    ring.reset_unit(unit, cycles);
    tick(cycles + 1);
    check(ring.model[unit].rejoin && ring.e_of(unit) == min2(ring.cfg[unit].floor, BASE),
          $sformatf("unit %0d not in rejoin at the floor after its reset", unit));
    // A token lost in the unit's own pipeline costs a second issue, because the new token is dropped too
    deadline = ring.cycle + 2 * (lease + 2 * round) + 4 * round;
    while (ring.model[unit].rejoin && ring.cycle < deadline) tick();
    check(!ring.model[unit].rejoin, $sformatf("unit %0d still in rejoin", unit));
    check(ring.model[unit].rejoin_drops == drops_before + 1,
          $sformatf("unit %0d dropped %0d tokens in rejoin, expected 1", unit,
                    ring.model[unit].rejoin_drops - drops_before));
    check(ring.model[master_unit].issues > issues_before,
          $sformatf("unit %0d left rejoin with a token the master issued before its drop", unit));
    $display("%s: unit %0d reset%s: left rejoin %0d cycles after the reset", name, unit,
             in_visit ? " in a visit" : "", ring.model[unit].last_rejoin_exit -
             ring.model[unit].last_reset_end);
  endtask

  virtual task body();
    int from;
    bring_up();
    wait_loans('{0, 1, 2}, '{6, 7, 8}, 5000, 40);
    reset_and_rejoin(1, 1, 1);
    // The other resets start just after a unit upstream has taken the token, so the token reaches
    // every reset unit after its reset. A token lost in the reset would leave the unit to race a
    // new token against its idle count, and whether it dropped one would depend on the hops.
    wait_loans('{0, 1, 2}, '{6, 7, 8}, 5000, 40);
    wait_take(master_unit, 4 * round);
    reset_and_rejoin(7, 8, 0);
    wait_loans('{0, 1, 2}, '{6, 7, 8}, 5000, 40);

    // Two units at once, with the token between them
    wait_take(5, 4 * round);
    ring.reset_unit(4, 2);
    reset_and_rejoin(9, 2, 0);

    // A disabled unit in rejoin drops its first token too
    wait_loans('{0, 1, 2}, '{6, 7, 8}, 5000, 40);
    enable(10, 0);
    tick(4);
    wait_take(master_unit, 4 * round);
    reset_and_rejoin(10, 3, 0);
    enable(10, 1);

    // With no token at all, rejoin ends on the idle counter
    wait_loans('{0, 1, 2}, '{6, 7, 8}, 5000, 40);
    enable(master_unit, 0);
    ring.lose_token(master_unit, ring.cycle);
    tick(round);
    ring.reset_unit(5, 2);
    tick(3);
    while (ring.model[5].rejoin && ring.cycle < ring.model[5].last_reset_end + lease + 4 * round) tick();
    check(ring.model[5].last_rejoin_exit - ring.model[5].last_reset_end == lease + 2 * round + 1,
          $sformatf("unit 5 left rejoin %0d cycles after its reset with no token, expected POOL_LEASE + 2 x POOL_ROUND + 1",
                    ring.model[5].last_rejoin_exit - ring.model[5].last_reset_end));
    from = ring.cycle;
    enable(master_unit, 1);
    wait_loans('{0, 1, 2}, '{6, 7, 8}, 5000, 60);
    $display("%s: pooling again %0d cycles after the master was enabled", name, ring.cycle - from);
  endtask
endclass

// LEASE RESTARTED ON A BORROWER
// Becoming the active master and an enable both clear Q. On a unit that still borrows while the
// token is lost, this restarts its lease after the lenders' restore, which the sum does not allow.
// Case A moves the master onto the borrower, case B enables the borrower from a drain.
class tq_ring_lease_restart extends tq_ring_directed;
  function new(int seed);
    super.new("ring_lease_restart", seed);
  endfunction

  virtual function void configure();
    super.configure();
    demand0[0] = IDLE;
    demand0[6] = CAPPED;
  endfunction

  // Loses the token just after the lender, then restarts the borrower's Q a round and a half later
  task automatic restart_case(string what, bit by_master);
    int x0;
    int over_before = ring.over_cycles;
    int first = -1;
    int last = -1;
    int worst_over = 0;
    int deadline;
    wait_loans('{0}, '{6}, 5000, 60);
    if (!by_master) begin
      enable(6, 0);
      tick(3);
    end
    wait_take(0, 4 * round);
    x0 = ring.cycle - 1;
    ring.lose_token(0, ring.cycle);
    while (ring.cycle < x0 + round + round / 2) tick();
    if (by_master) begin
      master(master_unit, 0);
      tick(4);
      master(6, 1);
    end else begin
      enable(6, 1);
    end
    deadline = ring.cycle + lease + 4 * round;
    while (ring.cycle < deadline) begin
      tick();
      if (ring.sum_e + ring.sum_f > ring.sum_base) begin
        if (first < 0) first = ring.cycle - 1;
        last = ring.cycle - 1;
        worst_over = max2(worst_over, ring.sum_e + ring.sum_f - ring.sum_base);
      end
    end
    check(ring.over_cycles == over_before,
          $sformatf("%s: lender's last visit in cycle %0d, restored in %0d; borrower's lease restarted, expiry in %0d; sum over by %0d mW from cycle %0d to %0d",
                    what, x0, ring.model[0].last_restore, ring.model[6].last_expiry, worst_over,
                    first, last));
    if (by_master) begin
      master(6, 0);
      tick(4);
      master(master_unit, 1);
      tick(lease + 4 * round);
    end
  endtask

  virtual task body();
    bring_up();
    restart_case("master moved onto a borrower while the token is lost", 1);
    restart_case("draining borrower enabled while the token is lost", 0);
  endtask
endclass
