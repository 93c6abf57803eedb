// DEAD BAND UNDER STEADY DEMAND
// Unit 6 carries a mean load just above its base with a ripple wider than POOL_MARGIN, so it is
// bound in some cycle of every period while its mean stays below its limit. The other eleven are
// idle lenders with floors that keep the token well below H, so that a return always has room.
// Once its borrow has settled no unit may alternate a lend and a borrow, and the ring makes at
// most MAX_MOVES lends and borrows in any estimation period of unit 6.
class tq_ring_dead_band extends tq_ring_directed;
  localparam int BORROWER = 6;
  localparam int LOAD = 10300;
  localparam int RIPPLE = 700;
  localparam int RIPPLE_HALF = 8;
  localparam int SETTLE_ROUNDS = 30;
  localparam int WINDOW_PERIODS = 60;
  localparam int MAX_MOVES = 1;
  localparam int LENDER_FLOOR = 9500;

  bit counting;
  int moves_now;
  int moves_window;
  int busy_periods;
  int periods;
  int worst_period;
  int visit_due  [NUM_UNITS];  // cycle in which the move of a visit shows on the events
  int last_kind  [NUM_UNITS];  // 1 lend, -1 borrow, 0 no move at the last visit
  int alternations[NUM_UNITS];

  function new(int seed);
    super.new("ring_dead_band", seed);
    counting = 0;
  endfunction

  virtual function void configure();
    super.configure();
    foreach (demand0[i]) begin
      demand0[i] = IDLE;
      cfg0[i].floor = LENDER_FLOOR;
    end
    demand0[BORROWER] = LOAD;
  endfunction

  // Moves are taken from the DUT's events. A visit's token event comes two cycles before its
  // lend or borrow event.
  virtual function void check_cycle();
    if (!counting) return;
    foreach (ring.seen[i]) begin
      pool_event_t ev = ring.seen[i].ev;
      if (ev.lend || ev.borrow) moves_now++;
      if (visit_due[i] == ring.cycle) begin
        int kind = ev.lend ? 1 : ev.borrow ? -1 : 0;
        if (kind * last_kind[i] < 0) begin
          alternations[i]++;
          if (alternations.sum() <= 5)
            $display("%s: cycle %0d: unit %0d %s", name, ring.cycle, i,
                     (kind > 0) ? string'("lends after a borrow") : string'("borrows after a lend"));
        end
        last_kind[i] = kind;
      end
      if (ev.token && !ev.dropped) visit_due[i] = ring.cycle + 2;
    end
    if (ring.power[BORROWER].count != 0) return;
    periods++;
    moves_window += moves_now;
    worst_period = max2(worst_period, moves_now);
    if (moves_now > MAX_MOVES) busy_periods++;
    moves_now = 0;
  endfunction

  virtual task body();
    int start;
    int borrowed;
    ring.power[BORROWER].ripple = RIPPLE;
    ring.power[BORROWER].ripple_half = RIPPLE_HALF;
    bring_up();
    start = ring.cycle;
    while (ring.cycle - start < SETTLE_ROUNDS * round) tick();
    borrowed = ring.model[BORROWER].borrowed;
    check(borrowed > 0, $sformatf("unit %0d borrowed nothing in %0d rounds", BORROWER, SETTLE_ROUNDS));

    // Count from the start of a period of the borrower
    while (ring.power[BORROWER].count != 0) tick();
    foreach (visit_due[i]) begin
      visit_due[i] = -1;
      last_kind[i] = 0;
      alternations[i] = 0;
    end
    moves_now = 0;
    moves_window = 0;
    busy_periods = 0;
    periods = 0;
    worst_period = 0;
    counting = 1;
    while (periods < WINDOW_PERIODS) tick();
    counting = 0;

    check(alternations.sum() == 0,
          $sformatf("%0d visits with a lend after a borrow or a borrow after a lend", alternations.sum()));
    check(busy_periods == 0,
          $sformatf("%0d of %0d estimation periods with more than %0d lends and borrows (at most %0d)",
                    busy_periods, periods, MAX_MOVES, worst_period));
    $display("%s: unit %0d at E %0d (B %0d at the end of settling, mean load %0d mW, ripple %0d mW, margin %0d mW)",
             name, BORROWER, ring.e_of(BORROWER), borrowed, LOAD, RIPPLE, ring.cfg[BORROWER].margin);
    $display("%s: figure: %0d lends and borrows in %0d estimation periods of %0d cycles, at most %0d in one, %0d alternations",
             name, moves_window, periods, period[BORROWER], worst_period, alternations.sum());
  endtask
endclass

// FULL TOKEN
// Eleven idle lenders fill the token to H while unit 6 borrows its maximum. The borrower is then
// disabled, and later called back by a recall of every lender. Each time it must be back at B = 0
// within ceil(B / POOL_STEP) + SLACK_ROUNDS rounds. With no loss and no reset the sum holds with
// equality, so a free budget wrapped at 8191 shows as a loss.
class tq_ring_full_token extends tq_ring_directed;
  localparam int BORROWER = 6;
  localparam int SLACK_ROUNDS = 4;

  int h;
  bit exact;
  int sum_errors;
  int max_free;

  function new(int seed);
    super.new("ring_full_token", seed);
    exact = 0;
    sum_errors = 0;
    max_free = 0;
  endfunction

  virtual function void configure();
    super.configure();
    foreach (demand0[i]) demand0[i] = IDLE;
    demand0[BORROWER] = CAPPED;
    h = FREE_MAX - cfg0[0].step;
  endfunction

  virtual function void check_cycle();
    foreach (ring.seen[i])
      if (ring.seen[i].valid && is_token(ring.seen[i].data))
        max_free = max2(max_free, flit_free(ring.seen[i].data));
    if (exact && ring.sum_e + ring.sum_f != ring.sum_base) begin
      sum_errors++;
      if (sum_errors <= 5)
        check(0, $sformatf("sum of E %0d and F %0d is not the sum of the bases %0d with no loss",
                           ring.sum_e, ring.sum_f, ring.sum_base));
    end
  endfunction

  // Runs until the borrower holds its maximum and the token is filled to H
  task automatic wait_full(int rounds);
    int deadline = ring.cycle + rounds * round;
    max_free = 0;
    while (ring.cycle < deadline &&
           !(ring.model[BORROWER].borrowed == ring.cfg[BORROWER].max_borrow && max_free >= h))
      tick();
    check(ring.model[BORROWER].borrowed == ring.cfg[BORROWER].max_borrow && max_free >= h,
          $sformatf("after %0d rounds B%0d is %0d and the token reached F %0d, expected %0d and %0d",
                    rounds, BORROWER, ring.model[BORROWER].borrowed, max_free,
                    ring.cfg[BORROWER].max_borrow, h));
  endtask

  // Runs until the borrower is back at B = 0, within the stated number of rounds
  task automatic wait_paid(string what, int from);
    int amount = ring.model[BORROWER].borrowed;
    int rounds = (amount + ring.cfg[BORROWER].step - 1) / ring.cfg[BORROWER].step + SLACK_ROUNDS;
    int takebacks = 0;
    while (ring.model[BORROWER].borrowed > 0 && ring.cycle - from < rounds * round) tick();
    check(ring.model[BORROWER].borrowed == 0,
          $sformatf("%s: B%0d still %0d after %0d rounds (stated bound for %0d mW)", what,
                    BORROWER, ring.model[BORROWER].borrowed, rounds, amount));
    foreach (ring.model[i]) takebacks += ring.model[i].takebacks;
    $display("%s: figure: %s: %0d mW handed back in %0d cycles (%0d rounds of POOL_ROUND %0d, bound %0d rounds), %0d take-backs so far",
             name, what, amount, ring.cycle - from, (ring.cycle - from + round - 1) / round, round,
             rounds, takebacks);
  endtask

  virtual task body();
    int from;
    int takebacks = 0;
    bring_up();
    exact = 1;
    wait_full(40);

    // Drain into a full token
    from = ring.cycle;
    enable(BORROWER, 0);
    wait_paid("drain", from);
    foreach (ring.model[i]) takebacks += ring.model[i].takebacks;
    check(takebacks > 0, "no lender took back from a full token, so the drain did not meet one");

    // Recall of every lender while the token is full
    enable(BORROWER, 1);
    wait_full(40);
    from = ring.cycle;
    foreach (ring.model[i]) if (i != BORROWER) demand(i, CAPPED);
    wait_paid("recall", from);
    from = ring.cycle;
    while (ring.total_lent() > 0 && ring.cycle - from < 40 * round) tick();
    check(ring.total_lent() == 0, $sformatf("%0d mW still lent 40 rounds after the borrower paid",
                                            ring.total_lent()));
    $display("%s: largest F %0d (H %0d), %0d lends of own budget past H, %0d cycles off the exact sum",
             name, max_free, h, room_errors, sum_errors);
  endtask
endclass

// NO EXPIRY WITHOUT A LOAN
// Pooling starts on all twelve with every channel in its dead band, and the master then moves.
// Every lease ends, and no expiry may be raised. A loss with a loan held then raises exactly one,
// at the borrower, with the B it dropped.
class tq_ring_expiry_quiet extends tq_ring_directed;
  int expiries  [NUM_UNITS];
  int last_value[NUM_UNITS];

  function new(int seed);
    super.new("ring_expiry_quiet", seed);
  endfunction

  virtual function void check_cycle();
    foreach (ring.seen[i]) begin
      if (!ring.seen[i].ev.expiry) continue;
      expiries[i]++;
      last_value[i] = int'(ring.seen[i].ev.expiry_borrowed);
    end
  endfunction

  function void clear_counts(ref int lease_ends[NUM_UNITS]);
    foreach (expiries[i]) begin
      expiries[i] = 0;
      last_value[i] = -1;
      lease_ends[i] = ring.model[i].lease_ends;
    end
  endfunction

  // Every unit's lease must have ended since the counts were cleared, with no expiry raised
  function void check_quiet(string what, int lease_ends[NUM_UNITS]);
    foreach (expiries[i]) begin
      check(ring.model[i].lease_ends > lease_ends[i],
            $sformatf("%s: the lease of unit %0d did not end, so the case shows nothing", what, i));
      check(expiries[i] == 0, $sformatf("%s: unit %0d raised %0d expiries without a loan", what, i,
                                        expiries[i]));
    end
  endfunction

  task automatic wait_issue(int unit);
    int issues_before = ring.model[unit].issues;
    int deadline = ring.cycle + lease + 4 * round;
    while (ring.model[unit].issues == issues_before && ring.cycle < deadline) tick();
    check(ring.model[unit].issues > issues_before, $sformatf("unit %0d issued no token", unit));
    tick(2 * round);
  endtask

  virtual task body();
    int lease_ends[NUM_UNITS];
    int borrowed;
    int new_master = 8;
    clear_counts(lease_ends);
    bring_up();
    wait_issue(master_unit);
    check_quiet("start of pooling", lease_ends);

    clear_counts(lease_ends);
    master(master_unit, 0);
    tick(4);
    master(new_master, 1);
    master_unit = new_master;
    wait_issue(master_unit);
    check_quiet("master change", lease_ends);

    // A loan, then the token is lost on the hop after the lender
    demand(0, IDLE);
    demand(6, CAPPED);
    wait_loans('{0}, '{6}, 5000, 40);
    wait_take(0, 4 * round);
    clear_counts(lease_ends);
    borrowed = ring.model[6].borrowed;
    check(borrowed > 0, "unit 6 holds no loan at the loss");
    lose(0);
    wait_issue(master_unit);
    foreach (expiries[i]) begin
      if (i == 6)
        check(expiries[i] == 1 && last_value[i] == borrowed,
              $sformatf("loss: unit 6 raised %0d expiries (last with B %0d), expected one with B %0d",
                        expiries[i], last_value[i], borrowed));
      else
        check(expiries[i] == 0, $sformatf("loss: unit %0d raised %0d expiries without a loan", i,
                                          expiries[i]));
    end
    $display("%s: loss with B6 %0d: expiries%s", name, borrowed, expiries_str());
  endtask

  function string expiries_str();
    string s = "";
    foreach (expiries[i]) if (expiries[i] != 0) s = {s, $sformatf(" unit %0d x%0d (B %0d)", i, expiries[i], last_value[i])};
    return (s == "") ? " none" : s;
  endfunction
endclass

// TAKE-BACK OF A LENDER THAT DROPS ITS CLAIM
// Unit 6 lends to units 1, 2, 4 and 5 with a step of 2000 mW (H 6191). It then recalls while the
// borrowers drain, so its claim holds R above H, and it turns to a surplus before its next visit,
// where the drains have filled F above H. The Keep case drops the claim first and compares F with
// max(H, R) of the token as the claim leaves it.
class tq_ring_keep_claim extends tq_ring_directed;
  localparam int LENDER = 6;
  localparam int STEP = 2000;

  int borrowers[$] = '{1, 2, 4, 5};
  bit exact;

  function new(int seed);
    super.new("ring_keep_claim", seed);
    exact = 0;
  endfunction

  virtual function void configure();
    super.configure();
    foreach (cfg0[i]) begin
      cfg0[i].step = STEP;
      cfg0[i].margin = 0;
      cfg0[i].floor = 1000;
      cfg0[i].max_borrow = 2000;
    end
  endfunction

  virtual function void check_cycle();
    if (exact && ring.sum_e + ring.sum_f != ring.sum_base)
      check(0, $sformatf("sum of E %0d and F %0d is not the sum of the bases %0d with no loss",
                         ring.sum_e, ring.sum_f, ring.sum_base));
  endfunction

  virtual task body();
    int deadline;
    int level_before;
    foreach (ring.power[i]) ring.power[i].force_meas(0, 0, 0);
    ring.power[LENDER].force_meas(0, 0, 1);
    foreach (borrowers[k]) ring.power[borrowers[k]].force_meas(LIMIT_MAX, 1, 1);
    bring_up();
    exact = 1;
    deadline = ring.cycle + 40 * round;
    while (ring.cycle < deadline && !(ring.model[LENDER].lent == 9000 && ring.total_borrowed() == 8000))
      tick();
    check(ring.model[LENDER].lent == 9000 && ring.total_borrowed() == 8000,
          $sformatf("loans not in place:%s", loans_str()));

    // Recall into draining borrowers
    foreach (borrowers[k]) enable(borrowers[k], 0);
    ring.power[LENDER].force_meas(LIMIT_MAX, 1, 1);
    deadline = ring.cycle + 4 * round;
    while (ring.model[LENDER].claim == 0 && ring.cycle < deadline) tick();
    check(ring.model[LENDER].claim > 0, "unit 6 raised no claim");

    // Surplus at the next visit, with the claim still on the token
    ring.power[LENDER].force_meas(0, 0, 1);
    level_before = ring.model[LENDER].claim_level;
    deadline = ring.cycle + 4 * round;
    while (ring.model[LENDER].claim_level == level_before && ring.cycle < deadline) tick();
    check(ring.model[LENDER].claim_level > level_before,
          "unit 6 met no token with F and R above H while it held a claim");
    tick(3);
    $display("%s: figure: Keep with a claim: took back %0d mW, Lt %0d, C %0d", name,
             ring.model[LENDER].last_takeback, ring.model[LENDER].lent, ring.model[LENDER].claim);
    tick(4 * round);
    foreach (borrowers[k])
      check(ring.model[borrowers[k]].borrowed == 0,
            $sformatf("unit %0d still holds %0d mW after its drain", borrowers[k],
                      ring.model[borrowers[k]].borrowed));
  endtask
endclass
