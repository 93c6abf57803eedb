// BASE OF EVERY RING TEST
// The ring of tq_pool instances runs against its models. A test with a plan variant runs a second
// ring of models only on the same stimulus, which shows what the plan as first written would do.
class tq_ring_test;
  string  name;
  int     seed;
  tq_ring ring;
  tq_ring shadow;
  plan_e  shadow_plan;
  int     errors;
  int     checks;

  // OWN BUDGET ABOVE H
  int     room_h   [NUM_UNITS][4];  // H in force in each of the last four cycles
  int     room_free[NUM_UNITS];     // F of the token sent in the previous cycle, -1 for none
  int     room_lent[NUM_UNITS];
  int     room_rises;
  int     room_errors;

  // STIMULUS OF BOTH RINGS
  pool_cfg_t cfg0   [NUM_UNITS];
  int        latency[NUM_UNITS];
  int        worst;
  int        demand0[NUM_UNITS];
  int        period [NUM_UNITS];
  int        size;

  virtual tq_ring_ctl_if ctl;
  virtual tq_ring_if     ring_v[NUM_UNITS];
  virtual tq_cfg_if      cfg_v [NUM_UNITS];
  virtual tq_pool_if     pool_v[NUM_UNITS];

  function new(string name, int seed);
    this.name = name;
    this.seed = seed;
    errors = 0;
    checks = 0;
    shadow_plan = PLAN_SPEC;
    worst = 8;
    size = NUM_UNITS;
    room_rises = 0;
    room_errors = 0;
    for (int i = 0; i < NUM_UNITS; i++) begin
      room_free[i] = -1;
      room_lent[i] = 0;
      foreach (room_h[i][k]) room_h[i][k] = FREE_MAX;
      cfg0[i] = default_cfg();
      latency[i] = 1;
      demand0[i] = 0;
      period[i] = 64 + 8 * i;
    end
  endfunction

  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  // Called in every cycle after both rings are evaluated
  virtual function void check_cycle();
  endfunction

  // POOL_ROUND is twelve times the input register, the pipeline and the worst hop, plus slack
  function int round_for(int slack);
    return NUM_UNITS * (4 + worst) + slack;
  endfunction

  function void set_timing(int round, int lease);
    foreach (cfg0[i]) begin
      cfg0[i].round = round;
      cfg0[i].lease = lease;
    end
  endfunction

  task run();
    string plan_name;
    configure();
    ring = new(name, seed, 1, PLAN_SPEC, cfg0, latency, worst, demand0, period, size);
    ring.ring_v = ring_v;
    ring.cfg_v = cfg_v;
    ring.pool_v = pool_v;
    ring.ctl = ctl;
    // The shadow ring follows the specification until the test switches its plan on
    if (shadow_plan != PLAN_SPEC)
      shadow = new($sformatf("%s(plan %s)", name, shadow_plan.name()), seed, 0, PLAN_SPEC, cfg0,
                   latency, worst, demand0, period, size);
    if (shadow != null) foreach (shadow.model[i]) shadow.model[i].traced = 0;
    // A plan variant in the models of the DUT's ring shows that the scoreboard sees the difference
    if ($value$plusargs("model_plan=%s", plan_name)) begin
      plan_e p = p.first();
      do begin
        if (p.name() == plan_name) ring.set_plan(p);
        p = p.next();
      end while (p != p.first());
      $display("%s: the models of the DUT's ring follow the plan variant %s", name, ring.plan.name());
    end
    ring.start(4);
    if (shadow != null) shadow.start(4);
    if (ring.use_dut) begin
      ring.drive();
      ctl.armed = 1'b1;
    end
    $display("%s seed %0d: hops %s, POOL_ROUND %0d, POOL_LEASE %0d, master %0d", name, seed,
             latency_str(), cfg0[0].round, cfg0[0].lease, master_of(cfg0));
    body();
    finish();
  endtask

  function int master_of(pool_cfg_t c[NUM_UNITS]);
    foreach (c[i]) if (c[i].master) return i;
    return -1;
  endfunction

  function string latency_str();
    string s = "";
    foreach (latency[i]) s = {s, $sformatf("%0d", latency[i]), (i == NUM_UNITS - 1) ? "" : "/"};
    return $sformatf("%s (worst %0d)", s, worst);
  endfunction

  task tick(int n = 1);
    repeat (n) begin
      if (ring.use_dut) @(negedge ctl.clk);
      ring.eval();
      if (shadow != null) shadow.eval();
      check_room();
      check_cycle();
      ring.advance();
      if (shadow != null) shadow.advance();
      if (ring.use_dut) begin
        @(posedge ctl.clk);
        #1;
        ring.drive();
      end
    end
  endtask

  // STIMULUS TO BOTH RINGS
  function void base(int unit, int mw);
    ring.write_base(unit, mw);
    if (shadow != null) shadow.write_base(unit, mw);
  endfunction

  function void write_cfg(int unit, pool_cfg_t c);
    ring.write_cfg(unit, c);
    if (shadow != null) shadow.write_cfg(unit, c);
  endfunction

  function void enable(int unit, bit on);
    ring.write_enable(unit, on);
    if (shadow != null) shadow.write_enable(unit, on);
  endfunction

  function void master(int unit, bit on);
    ring.write_master(unit, on);
    if (shadow != null) shadow.write_master(unit, on);
  endfunction

  function void demand(int unit, int mw);
    ring.set_demand(unit, mw);
    if (shadow != null) shadow.set_demand(unit, mw);
  endfunction

  function void reset(int unit, int cycles);
    ring.reset_unit(unit, cycles);
    if (shadow != null) shadow.reset_unit(unit, cycles);
  endfunction

  function void lose(int h, int count = 1);
    ring.lose_token(h, ring.cycle, count);
    if (shadow != null) shadow.lose_token(h, shadow.cycle, count);
  endfunction

  // CHECKS
  function void check(bit ok, string what);
    checks++;
    if (ok) return;
    errors++;
    $display("CHECK FAILED %s seed=%0d cycle=%0d: %s", name, seed, ring.cycle, what);
  endfunction

  // A rise of Lt on the state shows a visit whose token left the unit in the cycle before and
  // whose H was read two cycles before that. The state after a reset cycle is not defined.
  function void check_room();
    foreach (ring.seen[i]) begin
      int h = room_h[i][(ring.cycle + 1) % 4];
      if (ring.seen[i].lent > room_lent[i] && !ring.was_reset[i]) begin
        room_rises++;
        if (room_free[i] < 0 || room_free[i] > h) room_errors++;
        if (room_free[i] < 0)
          check(0, $sformatf("unit %0d: Lt rose from %0d to %0d with no token sent in the cycle before",
                             i, room_lent[i], ring.seen[i].lent));
        else if (room_free[i] > h)
          check(0, $sformatf("unit %0d lent its own budget past H: Lt %0d to %0d, token sent with F %0d > %0d",
                             i, room_lent[i], ring.seen[i].lent, room_free[i], h));
      end
      room_lent[i] = ring.seen[i].lent;
      room_free[i] = (ring.seen[i].valid && is_token(ring.seen[i].data)) ? flit_free(ring.seen[i].data) : -1;
      room_h[i][ring.cycle % 4] = FREE_MAX - ring.in[i].cfg.step;
    end
  endfunction

  function void report_visits();
    string s = "";
    int takebacks = 0, own_past_h = 0, flips = 0, lease_ends = 0, claim_level = 0;
    foreach (ring.model[i]) begin
      claim_level += ring.model[i].claim_level;
      takebacks += ring.model[i].takebacks;
      own_past_h += ring.model[i].own_past_h;
      flips += ring.model[i].flips;
      lease_ends += ring.model[i].lease_ends;
    end
    for (int v = 1; v < V_COUNT; v++) begin
      int n = 0;
      int m = 0;
      foreach (ring.model[i]) begin
        n += ring.model[i].visits[v];
        m += ring.model[i].moves[v];
      end
      s = {s, $sformatf(" %s %0d/%0d", visit_name(visit_e'(v)), m, n)};
    end
    $display("%s: visit cases (moves/visits):%s", name, s);
    $display("%s: %0d take-backs from a full token, %0d lends of own budget above H in the models, %0d lend-borrow alternations, %0d lease ends, %0d Keep visits with F and R above H and a claim",
             name, takebacks, own_past_h, flips, lease_ends, claim_level);
    $display("%s: %0d rises of Lt checked against the F of the token sent, %0d past H", name,
             room_rises, room_errors);
  endfunction

  function void report_history();
    int takes = 0, issues = 0, expiries = 0, restores = 0, drops = 0, rdrops = 0;
    int lost = 0, delayed = 0, resets = 0;
    foreach (ring.model[i]) begin
      takes += ring.model[i].takes;
      issues += ring.model[i].issues;
      expiries += ring.model[i].expiries;
      restores += ring.model[i].restores;
      drops += ring.model[i].drops;
      rdrops += ring.model[i].rejoin_drops;
      lost += ring.hop[i].lost;
      delayed += ring.hop[i].delayed;
      resets += ring.resets[i];
    end
    $display("%s: %0d cycles, %0d visits, %0d tokens issued, %0d lost on hops, %0d dropped (%0d in rejoin), %0d expiries, %0d restores, %0d resets, %0d delayed flits, %0d flits of another type (%0d back at their hop), %0d control writes moved off a visit",
             name, ring.cycle, takes, issues, lost, drops, rdrops, expiries, restores, resets,
             delayed, ring.unknown_sent, ring.unknown_absorbed, ring.postponed);
  endfunction

  function void finish();
    bit ok;
    int sva = ring.use_dut ? ctl.sva_errors : 0;
    report_history();
    report_visits();
    ring.report_sum();
    if (shadow != null) shadow.report_sum();
    check(ring.over_cycles == 0, $sformatf("conservation sum over in %0d cycles, first in cycle %0d",
                                           ring.over_cycles, ring.first_over));
    check(sva == 0, $sformatf("%0d failures of the concurrent sum assertion", sva));
    foreach (ring.model[i])
      check(ring.model[i].own_past_h == 0,
            $sformatf("unit %0d: the model lent its own budget past H %0d times", i,
                      ring.model[i].own_past_h));
    foreach (ring.model[i])
      check(ring.model[i].range_errors == 0, $sformatf("unit %0d: the model put F or R out of 0 to 8191 %0d times",
                                                       i, ring.model[i].range_errors));
    if (ring.use_dut)
      $display("%s: %0d unit-cycles compared (%0d without state and events, after a reset cycle), %0d mismatches",
               name, ring.sb.compared, ring.sb.skipped, ring.sb.mismatches);
    if (ring.sb.mismatches != 0)
      $display("%s: first mismatch in cycle %0d at unit %0d:%s", name, ring.sb.first_cycle,
               ring.sb.first_unit, ring.sb.first_text);
    ok = errors == 0 && ring.sb.mismatches == 0;
    $display("%s seed %0d: %0d checks, %0d failed, %0d mismatches", name, seed, checks, errors,
             ring.sb.mismatches);
    if (ok) $display("PASS: %s seed %0d", name, seed);
    else $fatal(1, "FAIL: %s seed %0d", name, seed);
  endfunction
endclass
