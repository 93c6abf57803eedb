// RANDOM RING SET-UP
class tq_ring_knobs;
  rand int latency[NUM_UNITS];
  rand int extra;
  rand int slack;
  rand int lease_quarters;
  rand int base[NUM_UNITS];
  rand int floor_share[NUM_UNITS];  // percent of the base
  rand int step;
  rand int margin;
  rand int max_borrow;
  rand int master;
  rand int period[NUM_UNITS];
  rand int demand_share[NUM_UNITS];  // percent of the base

  constraint c_hops {
    foreach (latency[i]) latency[i] inside {[1:8]};
    extra inside {[0:4]};
    slack inside {[2:24]};
  }
  constraint c_lease {lease_quarters inside {[5:12]};}
  constraint c_limits {
    foreach (base[i]) base[i] inside {[4000:16000]};
    foreach (floor_share[i]) floor_share[i] dist {0 := 2, [10:60] := 8};
    step dist {[1:40] := 1, [41:400] := 6, [401:1200] := 1};
    margin inside {[0:1000]};
    max_borrow inside {[500:6000]};
    master inside {[0:NUM_UNITS-1]};
  }
  constraint c_channels {
    foreach (period[i]) period[i] inside {[48:160]};
    foreach (demand_share[i]) demand_share[i] inside {[10:180]};
  }
endclass

// RANDOM EVENTS
typedef enum int {
  EV_DEMAND,
  EV_BASE,
  EV_FIELDS,
  EV_FLOOR,
  EV_ENABLE,
  EV_RESET,
  EV_RESET_VISIT,
  EV_RESET_MASTER,
  EV_MOVE_MASTER,
  EV_LOSE,
  EV_DELAY,
  EV_UNKNOWN
} ring_event_e;

class tq_ring_event;
  rand ring_event_e kind;
  rand int unit;
  rand int other;
  rand int value;
  rand int gap;

  constraint c_kind {
    kind dist {
      EV_DEMAND := 40,
      EV_BASE := 6,
      EV_FIELDS := 4,
      EV_FLOOR := 4,
      EV_ENABLE := 6,
      EV_RESET := 4,
      EV_RESET_VISIT := 3,
      EV_RESET_MASTER := 1,
      EV_MOVE_MASTER := 1,
      EV_LOSE := 2,
      EV_DELAY := 6,
      EV_UNKNOWN := 8
    };
  }
  constraint c_args {
    unit inside {[0:NUM_UNITS-1]};
    other inside {[0:NUM_UNITS-1]};
    other != unit;
    value inside {[0:9999]};
    gap dist {[1:40] := 2, [41:400] := 6, [401:2000] := 2};
  }
endclass

// EVERYTHING MIXED
class tq_ring_random extends tq_ring_test;
  tq_ring_knobs knobs;
  tq_ring_event event_item;
  int           run_cycles;
  int           master_unit;
  int           master_next;   // unit to become master once the old one is off, or -1
  int           visit_reset;   // unit to reset at its next visit, or -1
  int           applied[ring_event_e];
  int           skipped;

  function new(string name, int seed, int run_cycles);
    super.new(name, seed);
    this.run_cycles = run_cycles;
    knobs = new();
    event_item = new();
    knobs.srandom(seed);
    event_item.srandom(seed * 7 + 1);
    master_next = -1;
    visit_reset = -1;
    skipped = 0;
  endfunction

  virtual function void configure();
    if (knobs.randomize() == 0) $fatal(1, "knobs do not randomize");
    worst = 0;
    foreach (latency[i]) begin
      latency[i] = knobs.latency[i];
      worst = max2(worst, latency[i]);
    end
    worst += knobs.extra;
    master_unit = knobs.master;
    foreach (cfg0[i]) begin
      cfg0[i].pwr_limit = knobs.base[i];
      cfg0[i].floor = knobs.base[i] * knobs.floor_share[i] / 100;
      cfg0[i].step = knobs.step;
      cfg0[i].margin = knobs.margin;
      cfg0[i].max_borrow = knobs.max_borrow;
      cfg0[i].master = (i == master_unit);
      cfg0[i].enable = 1;
      demand0[i] = knobs.base[i] * knobs.demand_share[i] / 100;
      period[i] = knobs.period[i];
    end
    set_timing(round_for(knobs.slack), round_for(knobs.slack) * knobs.lease_quarters / 4);
  endfunction

  function void configure_hops();
    foreach (ring.hop[i]) begin
      ring.hop[i].loss_ppm = 1500;
      ring.hop[i].delay_ppm = 20000;
    end
  endfunction

  function int rand_range(int lo, int hi);
    return lo + (event_item.value % (hi - lo + 1));
  endfunction

  function void apply(tq_ring_event ev);
    int        u = ev.unit;
    pool_cfg_t c = ring.cfg_of(u);
    // In rejoin E is min(floor, base), which a base or floor write moves against the loans the
    // unit forgot, so no write goes to a unit in reset or rejoin
    bit busy = ring.cfg_pending[u] || ring.reset_left[u] > 0 || !ring.in[u].rst_n || ring.model[u].rejoin;
    case (ev.kind)
      EV_DEMAND: demand(u, c.pwr_limit * rand_range(5, 190) / 100);
      EV_BASE: begin
        if (busy) begin
          skipped++;
          return;
        end
        base(u, rand_range(3000, 16000));
      end
      EV_FIELDS: begin
        if (busy) begin
          skipped++;
          return;
        end
        c.step = rand_range(1, 1000);
        c.margin = (ev.value * 7) % 1001;
        c.max_borrow = (ev.value * 13) % 6000 + 1;
        write_cfg(u, c);
      end
      EV_FLOOR: begin
        if (busy) begin
          skipped++;
          return;
        end
        c.floor = c.pwr_limit * rand_range(0, 80) / 100;
        write_cfg(u, c);
      end
      EV_ENABLE: begin
        if (busy || master_next >= 0) begin
          skipped++;
          return;
        end
        // Enabling clears Q, which restarts the lease of a draining borrower (see ring_lease_restart)
        if (!c.enable && ring.model[u].borrowed > 0) begin
          skipped++;
          return;
        end
        enable(u, c.enable ? 1'b0 : 1'b1);
      end
      EV_RESET, EV_RESET_VISIT, EV_RESET_MASTER: begin
        int target = (ev.kind == EV_RESET_MASTER) ? master_unit : u;
        if (ev.kind == EV_RESET_VISIT) begin
          visit_reset = target;
          return;
        end
        if (ring.cfg_pending[target] || ring.model[target].is_short(ring.cfg[target])) begin
          skipped++;
          return;
        end
        reset(target, rand_range(1, 8));
      end
      EV_MOVE_MASTER: begin
        if (master_next >= 0 || ring.cfg_pending[master_unit]) begin
          skipped++;
          return;
        end
        master(master_unit, 0);
        master_next = (master_unit + 1 + ev.other) % NUM_UNITS;
        if (master_next == master_unit) master_next = (master_unit + 1) % NUM_UNITS;
      end
      EV_LOSE: lose(u);
      EV_DELAY: begin
        if (worst > ring.hop[u].latency) ring.delay_flit(u, rand_range(1, worst - ring.hop[u].latency));
      end
      EV_UNKNOWN: begin
        if (!ring.inject_unknown(u)) begin
          skipped++;
          return;
        end
      end
    endcase
    if (tq_pool_ref::trace)
      $display("TRACE %0d event %s unit %0d other %0d value %0d", ring.cycle, ev.kind.name(), u,
               ev.other, ev.value);
    if (applied.exists(ev.kind)) applied[ev.kind]++;
    else applied[ev.kind] = 1;
  endfunction

  // The new master is set only once the old one is off, so there is never a second master, and
  // only while it borrows nothing, because becoming the active master clears Q and restarts its
  // lease
  function void move_master();
    if (master_next < 0) return;
    if (ring.model[master_next].borrowed > 0) master_next = (master_next + 1) % NUM_UNITS;
    if (ring.model[master_next].borrowed > 0 || ring.model[master_next].in_visit()) return;
    if (ring.cfg_pending[master_unit] || ring.cfg[master_unit].master) return;
    if (ring.cfg_pending[master_next] || ring.reset_left[master_next] > 0) return;
    master(master_next, 1);
    master_unit = master_next;
    master_next = -1;
  endfunction

  // The reset lands in the two cycles of the unit's next visit
  function void reset_in_visit();
    int u = visit_reset;
    if (u < 0 || !ring.model[u].in_visit()) return;
    visit_reset = -1;
    if (ring.cfg_pending[u] || ring.model[u].is_short(ring.cfg[u])) begin
      skipped++;
      return;
    end
    reset(u, 1 + event_item.value % 8);
    if (applied.exists(EV_RESET_VISIT)) applied[EV_RESET_VISIT]++;
    else applied[EV_RESET_VISIT] = 1;
  endfunction

  virtual task body();
    int    next_event = 0;
    string s = "";
    configure_hops();
    while (ring.cycle < run_cycles) begin
      tick();
      move_master();
      reset_in_visit();
      if (ring.cycle < next_event) continue;
      if (event_item.randomize() == 0) $fatal(1, "event does not randomize");
      apply(event_item);
      next_event = ring.cycle + event_item.gap;
    end

    // With the faults stopped the ring must come back to one token
    visit_reset = -1;
    foreach (ring.hop[i]) begin
      ring.hop[i].loss_ppm = 0;
      ring.hop[i].delay_ppm = 0;
      ring.hop[i].drop_count = 0;
    end
    while (master_next >= 0) begin
      tick();
      move_master();
    end
    foreach (cfg0[i]) if (!ring.cfg_of(i).enable) enable(i, 1);
    tick(4 * cfg0[0].lease + 8 * cfg0[0].round);
    check(ring.tokens == 1, $sformatf("%0d tokens in flight after the faults stop", ring.tokens));
    foreach (applied[k]) s = {s, $sformatf(" %s %0d", k.name(), applied[k])};
    $display("%s: events%s, %0d not applicable", name, s, skipped);
  endtask
endclass
