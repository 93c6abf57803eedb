// TOP-LEVEL COMMAND-PATH ENVIRONMENT
// Everything runs in one process at the falling clock edge. The registered outputs are stable
// there, and inputs driven there are taken at the next rising edge.
class tq_cmd_env;
  virtual tq_cmd_if vif;
  virtual tq_pwr_if pvif;
  tq_cmd_cfg cfg;
  tq_sched sched[NUM_SUBCH];
  tq_cmd_player player;
  tq_cmd_ref_model model;
  tq_dram_model dram;
  tq_cmd_scoreboard sb;
  tq_cmd_e2e e2e;
  tq_cmd_obligations obl;
  tq_cmd_cov cov;

  longint cycle;
  bit low[longint];
  tq_offer offers[longint];
  bit rst_prev = 1'b1;
  longint release_cycle = -1000;
  longint reset_start;
  int reset_in_flight;
  int resets;
  longint last_accept;
  int errors;
  int max_report = 20;
  bit stop;
  event tick;

  // prediction, offer and outputs of the step just taken, for a test that watches decisions
  tq_pred last_pred;
  tq_offer last_offer;
  tq_outputs last_out;

  // commit found through COMMIT_DONE on irq_o
  tq_active_cfg commit_next;
  bit commit_armed;
  longint commit_cycle = -1;
  bit irq_prev;

  // wait of every activate, read and write from its first offer, and from its first throttle
  // leave-out, to its pass; latest pass to each bank
  longint max_wait[3], max_throttle_wait[3];
  longint over_bound;
  longint late_from = -1;  // commands first throttled from this cycle on are timed in late_wait
  longint late_wait[3];  // their longest wait from the first throttle leave-out, to a pass or a later leave-out
  int starve_bound = 1024;
  longint bank_pass[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  longint inexact_cycles;

  // statistics
  longint n_passed[NUM_SUBCH];
  longint n_full[NUM_SUBCH], n_full_two[NUM_SUBCH];
  longint n_seen[NUM_SUBCH], n_passed_window[NUM_SUBCH];
  longint measure_until = 64'h7FFF_FFFF;
  longint n_left_late;
  longint n_release_offers;
  longint missing;
  longint warmup_until;
  longint act7_cycle[NUM_SUBCH];
  int act7_rank[NUM_SUBCH];
  int act7_bank[NUM_SUBCH];
  bit act7_pass[NUM_SUBCH];

  function new(virtual tq_cmd_if vif, tq_cmd_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    foreach (sched[s]) sched[s] = new(s, cfg);
    player = new();
    model = new();
    dram = new(cfg);
    sb = new();
    e2e = new();
    obl = new();
    cov = new();
    foreach (max_wait[k]) begin
      max_wait[k] = 0;
      max_throttle_wait[k] = 0;
      late_wait[k] = 0;
    end
    foreach (bank_pass[s, r, b]) bank_pass[s][r][b] = -1;
    foreach (n_passed[s]) begin
      n_passed[s] = 0;
      n_full[s] = 0;
      n_full_two[s] = 0;
      n_seen[s] = 0;
      n_passed_window[s] = 0;
      act7_cycle[s] = -10;
    end
  endfunction

  function void err(string msg);
    errors++;
    if (errors <= max_report) $display("ENV ERROR cycle=%0d: %s", cycle, msg);
  endfunction

  function void reset_at(longint start, int len);
    for (longint c = start; c < start + len; c++) low[c] = 1'b1;
  endfunction

  task run();
    fork
      sample_pin();
    join_none
    forever begin
      @(negedge vif.clk);
      step();
      ->tick;
      sample_hot();
    end
  endtask

  // The outputs are gated with rst_n without a flop, and step() samples them before it drives rst_n
  // for the cycle. The hot mask is sampled a little later, with the cycle's own rst_n in force, so
  // that the first cycle of a reset and the first cycle after it show what the block drives there.
  task sample_hot();
    #1;
    model.hot_hint(cycle - 1, vif.hint_rh_hot);
  endtask

  // The emergency pin as the block samples it, at the edge that ends each cycle
  task sample_pin();
    forever begin
      @(posedge vif.clk);
      if (pvif != null) model.limit.pin(cycle - 1, pvif.emergency === 1'b1);
    end
  endtask

  // The next commit, with its sanitized set; the step that sees irq_o rise hands it to the model
  function void expect_commit(tq_active_cfg next);
    commit_next = next.copy();
    commit_armed = 1'b1;
  endfunction

  task wait_cycles(int n);
    repeat (n) @(tick);
  endtask

  function void sample(tq_outputs out);
    out.accept = vif.sched_accept;
    out.valid = vif.phy_valid;
    out.ca0 = vif.phy_ca0;
    out.ca1 = vif.phy_ca1;
    out.cs = vif.phy_cs;
    out.slot = vif.phy_slot;
  endfunction

  function void drive(tq_offer o);
    vif.rst_n = o.rst_n;
    vif.sched_valid = o.valid;
    vif.sched_ca0 = o.ca0;
    vif.sched_ca1 = o.ca1;
    vif.sched_cs = o.cs;
    vif.sched_slot = o.slot;
    vif.sched_class = o.req_class;
  endfunction

  function int in_flight();
    int n = 0;
    foreach (sched[s]) n += sched[s].in_flight();
    return n;
  endfunction

  function bit pending();
    foreach (sched[s]) if (sched[s].enabled && sched[s].pending()) return 1;
    return player.active;
  endfunction

  function void step();
    tq_outputs out = new();
    tq_pred p;
    tq_offer o, old;
    bit rst = !low.exists(cycle);
    bit first_low = !rst && rst_prev;

    // OUTPUTS OF THIS CYCLE
    sample(out);
    if (!rst_prev) begin
      if (vif.hint_pullin !== '0 || vif.hint_urgent !== '0 || vif.hint_rfm !== '0 ||
          vif.hint_powerdown !== '0 || vif.hint_rh_hot !== '0)
        err("hint raised after a reset cycle");
      if (vif.irq !== 1'b0) err("irq_o raised after a reset cycle");
      if (vif.pready !== 1'b0) err("PREADY raised after a reset cycle");
    end
    if (commit_armed && vif.irq === 1'b1 && !irq_prev) begin
      commit_cycle = cycle - 1;
      commit_armed = 1'b0;
      model.commit(commit_cycle, commit_next);
    end
    irq_prev = vif.irq === 1'b1;
    model.exact = cfg.exact;
    model.hints(cycle, vif.hint_urgent, vif.hint_pullin, vif.hint_rfm);
    p = model.get(cycle, out);
    if (p != null && cfg.exact) sb.compare(cycle, p, out, first_low);
    else if (p != null) inexact_cycles++;
    else if (cycle > LATENCY) missing++;
    old = offers.exists(cycle - LATENCY) ? offers[cycle - LATENCY] : null;
    e2e.check(cycle, old, out);
    dram.receive(cycle, out);
    player.check(cycle, p);
    observe(out, old, p);
    if (old != null && p != null && p.seen()) sample_offer(old, p);
    waits(old, out, p);
    last_pred = p;
    last_offer = old;
    last_out = out;

    // NEXT OFFER
    o = new(cycle);
    o.rst_n = rst;
    if (player.active) player.fill(cycle, o);
    else foreach (sched[s]) sched[s].decide(cycle, o);
    if (!rst && o.valid == '0) o.valid = (NUM_SUBCH * NUM_CAND)'($urandom);
    foreach (sched[s]) begin
      foreach (sched[s].returned[i]) obl.returned(s, sched[s].returned[i]);
      sched[s].returned.delete();
    end
    obl.offer(cycle, o);
    foreach (sched[s]) sched[s].learn(cycle, out.accept[s]);
    obl.response(old, out.accept);
    if (old != null) begin
      for (int s = 0; s < NUM_SUBCH; s++)
        for (int j = 0; j < NUM_CAND; j++)
          if (old.cmd[s][j] != null && old.cmd[s][j].directed && out.accept[s][j])
            sched[s].commit_external(old.cmd[s][j], old.cmd[s][j].when());
    end
    drive(o);
    offers[cycle] = o;
    offers.delete(cycle - 8);
    void'(model.offer(o));
    for (int s = 0; s < NUM_SUBCH; s++)
      for (int j = 0; j < NUM_CAND; j++)
        if (o.valid[s][j] && o.cmd[s][j] != null && o.cmd[s][j].first_offer < 0 && rst)
          o.cmd[s][j].first_offer = cycle;

    // RESET BOOKKEEPING
    if (first_low) begin
      reset_start = cycle;
      reset_in_flight = in_flight();
      resets++;
    end
    if (rst && !rst_prev) begin
      release_cycle = cycle;
      if (o.count(0) + o.count(1) > 0) n_release_offers++;
      foreach (sched[s]) sched[s].release_cycle = cycle;
      if (resets > 1)
        cov.cg_reset.sample(reset_in_flight, int'(cycle - reset_start), o.count(0) + o.count(1));
    end

    // WATCHDOG AND BUDGET
    if (out.accept != '0) last_accept = cycle;
    if (!stop && pending() && cycle - last_accept > cfg.watchdog) begin
      err($sformatf("watchdog: no command passed for %0d cycles while work is pending", cfg.watchdog));
      stop = 1'b1;
    end
    if (!stop && cycle >= cfg.budget_cycles) begin
      err($sformatf("cycle budget of %0d exceeded", cfg.budget_cycles));
      stop = 1'b1;
    end
    if (stop) foreach (sched[s]) sched[s].enabled = 1'b0;

    rst_prev = rst;
    cycle++;
  endfunction

  // Longest wait of a command first throttled from late_from on, to a pass or a later leave-out
  function void note_late(int k, tq_cmd c, longint cycle);
    if (late_from >= 0 && c.first_throttle >= late_from && cycle - c.first_throttle > late_wait[k])
      late_wait[k] = cycle - c.first_throttle;
  endfunction

  // Longest waits by kind, from the first offer and from the first throttle leave-out that came
  // after the latest pass to the bank and the latest restart of its age. A bank expires at most
  // STARVE_BOUND cycles after that leave-out, so a later offer of the command must not get THROTTLE
  // again.
  function void waits(tq_offer old, tq_outputs out, tq_pred p);
    if (old == null) return;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int j = 0; j < NUM_CAND; j++) begin
        tq_cmd c = old.cmd[s][j];
        int k;
        if (!old.valid[s][j] || c == null || c.first_offer < 0 || tq_exempt_class(c.cls)) continue;
        k = c.cls == CLS_ACT ? 0 : c.cls == CLS_RD ? 1 : 2;
        if (p != null && (c.first_throttle >= 0 || p.outcome[s][j] == OUT_THROTTLE))
          c.trace = {c.trace, $sformatf(" %0d:%0d:%s", old.cycle, j, tq_out_name(p.outcome[s][j]))};
        if (out.accept[s][j] !== 1'b1) begin
          if (p == null || p.outcome[s][j] != OUT_THROTTLE) continue;
          if (c.first_throttle < 0 || bank_pass[s][c.rank][c.bank()] > c.first_throttle ||
              model.restart_at[s][c.rank][c.bank()] > c.first_throttle)
            c.first_throttle = old.cycle;
          else if (old.cycle - c.first_throttle >= starve_bound) begin
            over_bound++;
            if (over_bound <= 10)
              $display("STARVE cycle=%0d sub=%0d %s throttled %0d cycles after its first throttle leave-out in cycle %0d, bound %0d, offers (cycle:position:outcome)%s",
                       old.cycle, s, c.image(), old.cycle - c.first_throttle, c.first_throttle, starve_bound, c.trace);
          end
          note_late(k, c, old.cycle);
          continue;
        end
        bank_pass[s][c.rank][c.bank()] = old.cycle;
        if (old.cycle - c.first_offer > max_wait[k]) max_wait[k] = old.cycle - c.first_offer;
        if (c.first_throttle >= 0 && old.cycle - c.first_throttle > max_throttle_wait[k])
          max_throttle_wait[k] = old.cycle - c.first_throttle;
        note_late(k, c, old.cycle);
      end
    end
  endfunction

  // COVERAGE AND STATISTICS
  function void observe(tq_outputs out, tq_offer old, tq_pred p);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int acc = 0;
      for (int i = 0; i < NUM_PASS; i++) begin
        if (out.valid[s][i] !== 1'b1) continue;
        begin
          cmd_class_e cls = tq_decode(out.ca0[s][i]);
          cov.cg_pass.sample(int'(cls), int'(out.slot[s][i]), int'(out.cs[s][i]));
          if (tq_exempt_class(cls)) cov.cg_exempt.sample(int'(cls));
        end
      end
      if (old == null) continue;
      for (int j = 0; j < NUM_CAND; j++) begin
        if (!old.valid[s][j]) continue;
        acc += out.accept[s][j];
        if (old.cmd[s][j] != null)
          cov.cg_sched.sample(j, int'(out.accept[s][j]), old.cmd[s][j].offers, int'(old.cmd[s][j].cls));
        if (p != null && p.offer_n > 3 && !p.lost && !out.accept[s][j] && old.cycle >= warmup_until)
          n_left_late++;
      end
      n_passed[s] += acc;
      if (p != null && p.seen() && old.cycle >= warmup_until && old.cycle < measure_until) begin
        n_seen[s]++;
        n_passed_window[s] += acc;
        if (old.count(s) == NUM_CAND) begin
          n_full[s]++;
          if (acc == NUM_PASS) n_full_two[s]++;
        end
      end
    end
  endfunction

  function void sample_offer(tq_offer o, tq_pred p);
    if (!p.seen()) return;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int widths = 0;
      int mask = -1;
      bit renewed = 1'b0, fresh = 1'b0;
      for (int j = 0; j < NUM_CAND; j++) begin
        if (!o.valid[s][j]) continue;
        cov.cg_outcome.sample(4 * int'(p.outcome[s][j]) + j);
        widths += p.outcome[s][j] == OUT_WIDTH;
        if (p.outcome[s][j] == OUT_HELD) begin
          if (p.hold_renewed[s][j]) renewed = 1'b1;
          else fresh = 1'b1;
        end
        if (tq_decode(o.ca0[s][j]) == CLS_ACT && o.slot[s][j] <= 1) sample_pair(o, p, s, j);
      end
      if (o.count(s) == NUM_CAND) mask = int'(p.out.accept[s]);
      cov.cg_hold.sample(renewed ? 2 : fresh ? 1 : 0, widths > 2 ? 2 : widths, mask);
    end
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int j = 0; j < NUM_CAND; j++) begin
        if (o.valid[s][j] && o.slot[s][j] == 7 && tq_decode(o.ca0[s][j]) == CLS_ACT) begin
          act7_cycle[s] = o.cycle;
          act7_rank[s] = int'(o.cs[s][j]);
          act7_bank[s] = int'(o.ca0[s][j][CA_BA_LSB+:BA_W+BG_W]);
          act7_pass[s] = p.out.accept[s][j];
        end
      end
    end
  endfunction

  // Activate at the start of this offer against an activate in slot 7 of the previous one. An
  // activate in slot 7 takes slot 0 of the next offer on its own subchannel, so the closest pair
  // there is slot 7 and slot 1, and slot 7 and slot 0 meet only across the two subchannels.
  function void sample_pair(tq_offer o, tq_pred p, int s, int j);
    int rank = int'(o.cs[s][j]);
    int bank = int'(o.ca0[s][j][CA_BA_LSB+:BA_W+BG_W]);
    outcome_e out = p.outcome[s][j];
    if (o.slot[s][j] == 0) begin
      if (act7_cycle[1-s] == o.cycle - 1 && act7_pass[1-s] && out == OUT_PASS) cov.cg_act_pair.sample(4);
      return;
    end
    if (act7_cycle[s] != o.cycle - 1) return;
    if (act7_rank[s] != rank) begin
      if (!act7_pass[s]) cov.cg_act_pair.sample(3);
    end else if (act7_bank[s] == bank && out == OUT_HELD) cov.cg_act_pair.sample(2);
    else if (out == OUT_TIMING) cov.cg_act_pair.sample(act7_pass[s] ? 0 : 1);
  endfunction

  // TEST PHASES
  // Scheduler traffic for the given number of cycles, then drain; with park the banks are
  // closed and every rank is left active, ready for a directed case
  task run_traffic(longint cycles, bit park = 0);
    longint stop_at = cycle + cycles;
    start_traffic(park);
    while (cycle < stop_at && !stop) wait_cycles(1);
    drain_traffic();
  endtask

  task start_traffic(bit park = 0);
    foreach (sched[s]) begin
      sched[s].enabled = 1'b1;
      sched[s].traffic_on = 1'b1;
      sched[s].park = park;
    end
    last_accept = cycle;
  endtask

  // Traffic off and drained, then settle cycles
  task drain_traffic(int settle = 2);
    foreach (sched[s]) sched[s].traffic_on = 1'b0;
    while (!stop && (pending() || in_flight() > 0)) wait_cycles(1);
    wait_cycles(LATENCY + settle);
  endtask

  // One case file, after a reset of the block unless with_reset is 0. A case that breaks the
  // scheduler obligations on purpose runs with the assertions off, since the bound checkers
  // assert those obligations.
  task play(string path, bit with_reset = 1);
    longint base;
    if (!player.load(path)) begin
      err($sformatf("case %s could not be loaded", path));
      return;
    end
    foreach (sched[s]) sched[s].enabled = 1'b0;
    wait_cycles(LATENCY + 1);
    if (!dram.idle()) err($sformatf("the DRAM is not idle before case %s", path));
    base = with_reset ? cycle + 6 : cycle + 1;
    if (with_reset) reset_at(cycle + 2, 4);
    foreach (player.reset_at[i]) reset_at(base + player.reset_at[i], player.reset_len[i]);
    if (player.illegal) $assertoff;
    player.start(base);
    last_accept = cycle;
    while (!stop && !player.done(cycle)) wait_cycles(1);
    player.active = 1'b0;
    wait_cycles(2);
    if (player.illegal) $asserton;
  endtask

  // SUMMARY
  function int finish(string name);
    int total;
    longint sched_err = 0, offered = 0, left = 0, replay = 0, rule5 = 0;
    int max_offers = 0;
    foreach (sched[s]) begin
      sched_err += sched[s].errors;
      offered += sched[s].n_offered;
      left += sched[s].n_left;
      replay += sched[s].n_replayed;
      rule5 += sched[s].n_rule5;
      if (sched[s].max_offers > max_offers) max_offers = sched[s].max_offers;
    end
    if (e2e.accepted != e2e.on_phy) err($sformatf("%0d accepted but %0d on the PHY", e2e.accepted, e2e.on_phy));
    if (missing > 0) err($sformatf("%0d cycles had no prediction", missing));
    if (sb.compared == 0 && inexact_cycles == 0) err("nothing was compared");
    if (cfg.exact)
      $display("SUMMARY %s seed=%0d cycles=%0d compared=%0d mismatches=%0d delayed=%0d throttled=%0d", name,
               cfg.seed, cycle, sb.compared, sb.mismatches, sb.delayed, sb.throttled);
    else
      $display("SUMMARY %s seed=%0d cycles=%0d compared=%0d not_compared=%0d mismatches=%0d delayed=unchecked",
               name, cfg.seed, cycle, sb.compared, inexact_cycles, sb.mismatches);
    $display("SUMMARY %s hints_checked=%0d hint_errors=%0d commit_errors=%0d forced_spacings_checked=%0d forced_spacing_errors=%0d credit_saturated_cycles=%0d",
             name, model.hint_checked, model.hint_errors, model.commit_errors, model.spacing_checked,
             model.spacing_errors, model.cas.saturated);
    $display("SUMMARY %s hot_mask_cycles=%0d hot_mask_errors=%0d hot_mask_checks_after_reset=%0d/%0d/%0d steered_cycles=%0d dropped=%0d raa_left_out=%0d age_restarts=%0d",
             name, model.hot_cycles, model.hot_errors, model.hot_first_checked[0], model.hot_first_checked[1],
             model.hot_first_checked[2], model.rh.n_steered[0].sum() + model.rh.n_steered[1].sum(),
             model.rh.n_dropped, model.rh.n_raa_left[0] + model.rh.n_raa_left[1], model.restarts);
    $display("SUMMARY %s offers_checked_for_obligations=%0d one_cycle_ca1_not_carried=%0d", name, obl.checked,
             sb.ca1_changed);
    $display("SUMMARY %s offered=%0d accepted=%0d phy=%0d left_out=%0d replays=%0d max_offers=%0d rule5=%0d resets=%0d zero_in_first_reset_cycle=%0d",
             name, offered, e2e.accepted, e2e.on_phy, left, replay, max_offers, rule5, resets, sb.zero_first_reset);
    $display("SUMMARY %s dram_cmds=%0d act=%0d rd=%0d wr=%0d ref_ab=%0d ref_sb=%0d rfm=%0d sre=%0d pde=%0d mode=%0d unknown=%0d max_debt=%0d",
             name, dram.received, dram.count[0][CLS_ACT] + dram.count[1][CLS_ACT],
             dram.count[0][CLS_RD] + dram.count[1][CLS_RD], dram.count[0][CLS_WR] + dram.count[1][CLS_WR],
             dram.count[0][CLS_REF_AB] + dram.count[1][CLS_REF_AB],
             dram.count[0][CLS_REF_SB] + dram.count[1][CLS_REF_SB],
             dram.count[0][CLS_RFM_AB] + dram.count[1][CLS_RFM_AB] + dram.count[0][CLS_RFM_SB] + dram.count[1][CLS_RFM_SB],
             dram.count[0][CLS_SRE] + dram.count[1][CLS_SRE], dram.count[0][CLS_PDE] + dram.count[1][CLS_PDE],
             dram.count[0][CLS_MODE] + dram.count[1][CLS_MODE],
             dram.count[0][CLS_UNKNOWN] + dram.count[1][CLS_UNKNOWN], dram.max_debt);
    $display("SUMMARY %s errors: scoreboard=%0d e2e=%0d dram=%0d sched=%0d obligations=%0d case=%0d hints=%0d commits=%0d forced_spacing=%0d env=%0d",
             name, sb.mismatches, e2e.errors, dram.errors, sched_err, obl.errors, player.errors,
             model.hint_errors, model.commit_errors, model.spacing_errors, errors);
    if (model.hot_errors != 0) $display("SUMMARY %s errors: hot_mask=%0d", name, model.hot_errors);
    total = int'(sb.mismatches + e2e.errors + dram.errors + sched_err + obl.errors + player.errors +
                 model.hint_errors + model.commit_errors + model.spacing_errors + model.hot_errors + errors);
    return total;
  endfunction
endclass
