package tq_pool_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;
  import tq_pwr_env_pkg::*;
  import tq_pwr_test_pkg::*;
  import tq_pool_env_pkg::*;

  // Ring driver and monitor, set by the testbench top before any test is built
  virtual tq_ring_if ring_vif;

  typedef enum int {READ_LIMIT, READ_LOAN, READ_STATUS} tq_pool_read_e;

  localparam logic [APB_ADDR_W-1:0] REG_POOL_UNKNOWN = REG_POOL_TOKENS + 12'h1C;

  // Demand of an idle instance in percent of its base. A surplus begins two POOL_MARGINs (1 W at
  // reset) below the limit, so at bases of about 1.4 W an idle instance must draw almost nothing
  // to have budget to lend.
  localparam int IDLE_PCT = 5;

  // BASE TEST
  // The block's channel runs the power cap of the power tests, on the same traffic, weights and
  // loop settings, and sits at position 0 of a ring whose other eleven instances are models.
  class tq_pool_test extends test_pwr_cap;
    tq_pool_ring ring;
    tq_pool_cfg shadow;        // pool registers as written
    longint commit_seen = -1;
    int master_pos;            // 0 is the block
    real p0;
    int l_hi, l_lo, l_up;
    int base, borrow_max;

    // readouts against the account
    bit polling;
    longint poll_reads[3], poll_mismatches, drain_reads;
    longint first_base_read = -1, loss_watch = -1;
    longint loss_bound = -1, late_reads;
    int unknown_offset;        // what software loaded into POOL_UNKNOWN, less the flits before

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
      ring = new(ring_vif);
      ring.dut.trace = $test$plusargs("pool_trace");
      shadow = new();
    endfunction

    // RING PROCESS
    task run_ring();
      ring.attach(env.release_cycle);
      forever begin
        @(env.tick);
        follow_commit(env.cycle - 1);
        ring.step(env.cycle - 1, vif.rst_n === 1'b1);
      end
    endtask

    // A commit copies the pool registers and PWR_LIMIT into the active set from the next cycle
    function void follow_commit(longint c);
      tq_pool_cfg next;
      if (env.commit_cycle < 0 || env.commit_cycle == commit_seen) return;
      commit_seen = env.commit_cycle;
      next = shadow.copy();
      next.base = int'(regs.value[REG_PWR_LIMIT][15:0]);
      next.sanitize();
      ring.dut.configure(commit_seen + 1, next);
      ring.dut.snap(commit_seen + 1);
    endfunction

    // REGISTERS
    task write_pool();
      reg_write(REG_POOL_CTRL, {30'd0, shadow.master, shadow.enable});
      reg_write(REG_POOL_STEP, {16'(shadow.margin), 3'd0, 13'(shadow.step)});
      reg_write(REG_POOL_BOUNDS, {3'd0, 13'(shadow.max_borrow), 16'(shadow.floor_mw)});
      reg_write(REG_POOL_LEASE, 32'(shadow.lease));
      reg_write(REG_POOL_ROUND, 32'(shadow.round));
    endtask

    task commit_pool();
      take_apb();
      write_pool();
      reg_commit();
      main_apb = 1'b0;
    endtask

    task read_main(bit [11:0] addr, output bit [31:0] data, output longint a0, output longint a1);
      take_apb();
      a0 = now();
      reg_read(addr, data);
      a1 = now();
      main_apb = 1'b0;
    endtask

    task write_main(bit [11:0] addr, bit [31:0] data);
      take_apb();
      reg_write(addr, data);
      main_apb = 1'b0;
    endtask

    // POLLING OF THE READOUTS
    // POOL_LIMIT, POOL_LOAN and POOL_STATUS in turn, between the main thread's accesses, each
    // against the account's states over the cycles of the access. The pool hands the statistics
    // its state of the cycle before, so the window is one cycle earlier than the access.
    task poll();
      int k = 0;
      forever begin
        bit [31:0] data;
        longint a0, a1;
        tq_pool_read_e what;
        if (!polling || main_apb || env.stop) begin
          wait_cycles(1);
          continue;
        end
        what = tq_pool_read_e'(k % 3);
        lull_apb = 1'b1;
        a0 = now();
        reg_read(what == READ_LIMIT ? REG_POOL_LIMIT : what == READ_LOAN ? REG_POOL_LOAN : REG_POOL_STATUS, data);
        a1 = now();
        lull_apb = 1'b0;
        void'(check_read(what, data, a0, a1));
        k++;
        wait_cycles(2);
      end
    endtask

    function bit snap_matches(tq_pool_read_e what, bit [31:0] data, tq_pool_snap_t s);
      case (what)
        READ_LIMIT: return data == {14'd0, 18'(s.limit)};
        READ_LOAN: return data == {16'(s.lent), 3'd0, 13'(s.borrowed)};
        default: return data == {3'd0, 13'(s.claim), 10'd0, s.drain, s.rejoin, 4'(s.epoch)};
      endcase
    endfunction

    function string read_image(tq_pool_read_e what, bit [31:0] data);
      case (what)
        READ_LIMIT: return $sformatf("POOL_LIMIT=%h (E=%0d)", data, $signed(data[17:0]));
        READ_LOAN: return $sformatf("POOL_LOAN=%h (B=%0d Lt=%0d)", data, data[12:0], data[31:16]);
        default: return $sformatf("POOL_STATUS=%h (epoch=%0d rejoin=%0d drain=%0d claim=%0d)", data, data[3:0],
                                  data[4], data[5], data[28:16]);
      endcase
    endfunction

    function bit check_read(tq_pool_read_e what, bit [31:0] data, longint a0, longint a1);
      tq_pool_snap_t found[$];
      string states = "";
      bit ok = 1'b0;
      ring.dut.states(a0 - 2, a1, found);
      poll_reads[what]++;
      if (what == READ_STATUS && data[5]) drain_reads++;
      foreach (found[i]) begin
        ok |= snap_matches(what, data, found[i]);
        states = {states, $sformatf(" [from %0d: B=%0d Lt=%0d C=%0d E=%0d epoch=%0d rejoin=%0d drain=%0d]",
                                    found[i].from, found[i].borrowed, found[i].lent, found[i].claim,
                                    found[i].limit, found[i].epoch, found[i].rejoin, found[i].drain)};
      end
      if (what == READ_LIMIT && loss_watch >= 0 && first_base_read < 0 && a0 > loss_watch &&
          $signed(data[17:0]) == ring.dut.cfg.base)
        first_base_read = a0;
      if (what == READ_LIMIT && loss_bound >= 0 && a0 > loss_bound + 1 && $signed(data[17:0]) != ring.dut.cfg.base) begin
        late_reads++;
        if (late_reads <= 5)
          fail($sformatf("POOL_LIMIT read in cycles %0d..%0d shows %0d, not the base %0d, after cycle %0d", a0, a1,
                         $signed(data[17:0]), ring.dut.cfg.base, loss_bound));
      end
      if (!ok) begin
        poll_mismatches++;
        if (poll_mismatches <= 20)
          fail($sformatf("read in cycles %0d..%0d: %s, the account gives%s", a0, a1, read_image(what, data), states));
      end
      return ok;
    endfunction

    // SET-UP
    task start_pool();
      start_pwr();
      fork
        run_ring();
        poll();
      join_none
    endtask

    // Loop and weights of the power-cap tests, the uncapped power of the traffic and its limits
    task prepare();
      start_pool();
      program_weights();
      program_loop(20000);
      write_pool();
      reg_commit();
      start_telemetry();
      traffic(64'd10_000_000);
      uncapped(p0, l_hi, l_lo, l_up);
      polling = 1'b1;
    endtask

    // Eleven instances with bases around the block's, idle, hops of 0 to 3 stages
    function void place_nodes(int around);
      for (int p = 1; p < ring.N; p++) begin
        ring.node[p].cfg.base = around * $urandom_range(120, 80) / 100;
        ring.node[p].cfg.floor_mw = ring.node[p].cfg.base * 4 / 10;
        ring.node[p].period = $urandom_range(3072, 1024);
      end
      foreach (ring.hop[p]) ring.hop[p] = $urandom_range(3, 0);
      ring.configure_nodes(shadow);
      peers(IDLE_PCT);
      if (ring.round_trip() > shadow.round)
        fail($sformatf("the ring's round trip of %0d cycles is over POOL_ROUND %0d", ring.round_trip(), shadow.round));
      $display("INFO %s ring: %s, master at position %0d", name, ring.describe(), master_pos);
    endfunction

    // An idle block lends only down to its idle power plus two POOL_MARGINs, so a floor that
    // binds sits between that and the base
    function int lend_floor(int base);
      int fl = base - shadow.step - 50;
      if (fl <= int'(floor_mw()) + 2 * shadow.margin)
        fail($sformatf("POOL_FLOOR %0d would not bind above the idle power %0.0f plus twice POOL_MARGIN %0d", fl,
                       floor_mw(), shadow.margin));
      return fl;
    endfunction

    // Every model instance demands this share of its base
    function void peers(int pct);
      for (int p = 1; p < ring.N; p++) ring.set_demand(p, ring.node[p].cfg.base * pct / 100);
    endfunction

    task start_ring();
      ring.start(now(), master_pos);
      wait_cycles(20 * ring.round_trip());
      $display("INFO %s ring started in cycle %0d, free budget %0d mW in flight after 20 rounds, lent by the instances %0d mW",
               name, now() - 20 * ring.round_trip(), ring.free_in_flight(), ring.lent_by_nodes());
    endtask

    task join_pool();
      shadow.enable = 1'b1;
      commit_pool();
      $display("INFO %s pooling enabled in cycle %0d", name, env.commit_cycle + 1);
    endtask

    // The capped block at the limits of the traffic, among eleven idle instances, for six periods.
    // A borrower sits at the lower limit and may borrow up to the upper one. A lender sits at the
    // upper limit with a floor that binds and may borrow two steps.
    task place_block(bit lender);
      if (lender) begin
        base = l_up;
        borrow_max = 2 * shadow.step;
        shadow.floor_mw = lend_floor(base);
      end else begin
        base = l_lo;
        borrow_max = l_up - l_lo;
      end
      shadow.max_borrow = borrow_max;
      master_pos = $urandom_range(11, 1);
      place_nodes(base);
      cap_on(base);
      wait_cycles(6 * period);
    endtask

    // The block borrows up to POOL_MAX_BORROW
    task borrow_full(output longint reached);
      longint limit = now() + 24 * period;
      while (ring.dut.full_borrow < 0 && now() < limit) wait_cycles(16);
      reached = ring.dut.full_borrow;
      if (reached < 0) begin
        fail($sformatf("the block borrowed %0d of POOL_MAX_BORROW %0d mW in %0d cycles", ring.dut.borrowed,
                       borrow_max, 24 * period));
        return;
      end
      $display("MEASURED %s first_borrow_cycle=%0d full_borrow_cycle=%0d rounds_to_max_borrow=%0d cycles_to_max_borrow=%0d max_borrow=%0d base=%0d",
               name, ring.dut.first_borrow, reached, ring.dut.full_borrow_tokens - ring.dut.first_borrow_tokens + 1,
               reached - ring.dut.first_borrow, borrow_max, base);
    endtask

    // Mean power per period from the block's last move, until its limit holds still for the
    // whole settling window
    task settle(int index, string label, longint t0, int dir, output int target);
      for (int k = 0; k < 3; k++) begin
        follow_step(t0);
        if (ring.dut.last_move <= t0) break;
        $display("INFO %s %s: the block's limit moved again in cycle %0d, followed from there", name, label,
                 ring.dut.last_move);
        t0 = ring.dut.last_move;
      end
      target = ring.dut.limit();
      analyze(index, label, t0, target, dir);
    endtask

    // Each counter against the events the ring saw, over the cycles of its read
    task check_counters(int offset);
      string names[8] = '{"POOL_TOKENS", "POOL_LENDS", "POOL_BORROWS", "POOL_RECALLS", "POOL_EXPIRIES", "POOL_REGENS",
                          "POOL_DROPPED", "POOL_UNKNOWN"};
      for (int k = 0; k < 8; k++) begin
        bit [31:0] data;
        longint a0, a1, ev[$];
        bit ok = 1'b0;
        longint lo = -1, hi = -1;
        read_main(REG_POOL_TOKENS + 12'(4 * k), data, a0, a1);
        case (k)
          0: ev = ring.dut.ev_token;
          1: ev = ring.dut.ev_lend;
          2: ev = ring.dut.ev_borrow;
          3: ev = ring.dut.ev_recall;
          4: ev = ring.dut.ev_expiry;
          5: ev = ring.dut.ev_issue;
          6: ev = ring.dut.ev_dropped;
          default: ev = ring.dut.ev_unknown;
        endcase
        for (longint x = a0 - 2; x <= a1 + 2; x++) begin
          longint n = tq_pool_inst::count_upto(ev, x) + (k == 7 ? offset : 0);
          if (lo < 0) lo = n;
          hi = n;
          ok |= data == 32'(n);
        end
        $display("MEASURED %s %s=%0d ring=%0d..%0d", name, names[k], data, lo, hi);
        if (!ok) fail($sformatf("%s reads %0d, the ring saw %0d..%0d over the read", names[k], data, lo, hi));
      end
    endtask

    // RESULTS
    task finish_pool(string figures);
      wait_cycles(4 * ring.round_trip());
      check_counters(unknown_offset);
      polling = 1'b0;
      wait_cycles(16);
      errors += ring.errors + ring.dut.errors;
      $display("SUMMARY pool_figures test=%s seed=%0d%s", name, seed, figures);
      $display("SUMMARY %s ring sum_checked_cycles=%0d sum_errors=%0d worst_excess_mw=%0d at_cycle=%0d readouts limit=%0d loan=%0d status=%0d mismatches=%0d block_errors=%0d ring_errors=%0d",
               name, ring.sum_checked, ring.sum_errors, ring.worst_excess, ring.worst_excess_at, poll_reads[READ_LIMIT],
               poll_reads[READ_LOAN], poll_reads[READ_STATUS], poll_mismatches, ring.dut.errors, ring.errors);
      $display("SUMMARY %s block tokens=%0d visits_left=%0d lends=%0d borrows=%0d recalls=%0d pays=%0d takebacks=%0d handbacks=%0d forwards=%0d dropped=%0d unknown=%0d expiries=%0d issues=%0d most_borrowed=%0d most_lent=%0d lends_checked_against_floor=%0d",
               name, ring.dut.ev_token.size(), ring.dut.tokens_seen, ring.dut.ev_lend.size(), ring.dut.ev_borrow.size(),
               ring.dut.ev_recall.size(), ring.dut.n_pays, ring.dut.n_takebacks, ring.dut.n_handbacks,
               ring.dut.n_forwards, ring.dut.ev_dropped.size(), ring.dut.ev_unknown.size(), ring.dut.ev_expiry.size(),
               ring.dut.ev_issue.size(), ring.dut.most_borrowed, ring.dut.most_lent, ring.dut.floor_checked);
      if (ring.sum_checked == 0) fail("the conservation sum was never checked");
      if (poll_reads[READ_LIMIT] + poll_reads[READ_LOAN] + poll_reads[READ_STATUS] < 100)
        fail("fewer than 100 readouts were compared with the account");
      env.stop = 1'b1;
      wait_traffic();
      check_model();
    endtask

    // EVENT LOG
    task empty_log();
      write_main(REG_LOG_STATUS, 32'h1);
    endtask

    task read_log(output tq_log_entry_t entries[$]);
      bit [31:0] data, hi;
      longint a0, a1;
      int count;
      entries.delete();
      read_main(REG_LOG_STATUS, data, a0, a1);
      count = data[6:0];
      if (data[8]) fail($sformatf("LOG_STATUS.OVERFLOW is set (LOG_STATUS=%h)", data));
      for (int i = 0; i < count && i < 64; i++) begin
        write_main(REG_LOG_INDEX, i);
        read_main(REG_LOG_DATA_HI, hi, a0, a1);
        entries.push_back(log_entry(0, hi));
      end
    endtask

    // Exactly n entries of the code, each with argument 0 and the value
    function void check_log(string what, tq_log_entry_t entries[$], int code, int n, int value);
      int seen = 0;
      string all = "";
      foreach (entries[i]) all = {all, $sformatf(" %0d:%0d:%0d", entries[i].code, entries[i].arg, entries[i].value)};
      $display("INFO %s %s: log entries (code:argument:value)%s", name, what, all);
      foreach (entries[i]) begin
        if (entries[i].code != code) continue;
        seen++;
        if (entries[i].arg != 0 || entries[i].value != value)
          fail($sformatf("%s: log code %0d with argument %0d value %0d, expected argument 0 value %0d", what, code,
                         entries[i].arg, entries[i].value, value));
      end
      if (seen != n) fail($sformatf("%s: %0d log entries of code %0d, expected %0d", what, seen, code, n));
    endfunction

    function string verdict(bit met);
      if (met) return "met";
      return "missed";
    endfunction

    // No lease of the block may end while the token goes round
    function void no_expiry(string phase);
      if (ring.dut.ev_expiry.size() > 0)
        fail($sformatf("%s: the account expects %0d lease expiries of the block, the first in cycle %0d, while the token went round",
                       phase, ring.dut.ev_expiry.size(), ring.dut.ev_expiry[0]));
    endfunction
  endclass

  // BORROW: the capped block borrows from eleven idle instances
  class test_pool_borrow extends tq_pool_test;
    localparam int MOVES_PER_PERIOD = 2;  // lends plus borrows of a settled borrower

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    // Most lends plus borrows of the block in one estimation period, over the whole periods from
    // cycle from to now
    function int busiest_period(longint from, output longint at, output int periods);
      int most = 0;
      periods = 0;
      at = -1;
      for (longint t = from; t + period <= now(); t += period) begin
        int n = 0;
        foreach (ring.dut.ev_lend[i]) if (ring.dut.ev_lend[i] >= t && ring.dut.ev_lend[i] < t + period) n++;
        foreach (ring.dut.ev_borrow[i]) if (ring.dut.ev_borrow[i] >= t && ring.dut.ev_borrow[i] < t + period) n++;
        periods++;
        if (n > most || at < 0) begin
          most = n;
          at = t;
        end
      end
      return most;
    endfunction

    virtual task body();
      longint reached, busiest_at;
      int target, most_moves, periods;
      prepare();
      place_block(1'b0);
      start_ring();
      join_pool();
      borrow_full(reached);
      if (reached >= 0) begin
        settle(1, "borrow", ring.dut.last_move, 1, target);
        if (target != base + borrow_max)
          fail($sformatf("the block's limit ended at %0d mW, expected the base %0d plus POOL_MAX_BORROW %0d", target,
                         base, borrow_max));
        $display("MEASURED pool_borrow last_borrow_cycle=%0d last_move_cycle=%0d limit=%0d settling_cycles=%0d",
                 ring.dut.last_borrow, ring.dut.last_move, target, step_settling[1]);

        // no return and borrow back once the block holds POOL_MAX_BORROW
        most_moves = busiest_period(reached + 3, busiest_at, periods);
        $display("MEASURED pool_borrow most_moves_per_period=%0d from_cycle=%0d periods=%0d bound=%0d", most_moves,
                 busiest_at, periods, MOVES_PER_PERIOD);
        if (periods < 4) fail($sformatf("only %0d whole periods after the full borrow were counted", periods));
        if (most_moves > MOVES_PER_PERIOD)
          fail($sformatf("the block made %0d lends and borrows in the period from cycle %0d, more than %0d",
                         most_moves, busiest_at, MOVES_PER_PERIOD));
      end
      no_expiry("borrow");
      finish_pool($sformatf(" base=%0d max_borrow=%0d rounds_to_max_borrow=%0d cycles_to_max_borrow=%0d settling_cycles=%0d overshoot_pct=%0.2f target=%s",
                            base, borrow_max, reached < 0 ? -1 : ring.dut.full_borrow_tokens - ring.dut.first_borrow_tokens + 1,
                            reached < 0 ? -1 : reached - ring.dut.first_borrow, step_settling[1],
                            100.0 * step_overshoot[1], verdict(step_met[1])));
    endtask
  endclass

  // RECALL: after the borrow, the instances' load rises and they take their budget back
  class test_pool_recall extends tq_pool_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      longint reached, rise, block_paid = -1, all_paid = -1, limit;
      int target;
      prepare();
      place_block(1'b0);
      start_ring();
      join_pool();
      borrow_full(reached);
      wait_cycles(4 * period);

      rise = now();
      peers(130);
      $display("INFO %s load of the instances raised to 130 %% of their bases in cycle %0d, lent %0d mW, free %0d mW, block B=%0d",
               name, rise, ring.lent_by_nodes(), ring.free_in_flight(), ring.dut.borrowed);
      limit = now() + 24 * period;
      while ((block_paid < 0 || all_paid < 0) && now() < limit) begin
        wait_cycles(4);
        if (block_paid < 0 && ring.dut.borrowed == 0) block_paid = ring.dut.last_move;
        if (all_paid < 0 && ring.lent_by_nodes() == 0 && ring.claims_of_nodes() == 0 && ring.dut.borrowed == 0 &&
            ring.borrowed_by_nodes() == 0)
          all_paid = now();
      end
      $display("MEASURED pool_recall rise_cycle=%0d block_paid_cycle=%0d cycles_to_block_paid=%0d cycles_to_every_recall_paid=%0d recalls_by_instances=%0d pays_by_block=%0d",
               rise, block_paid, block_paid < 0 ? -1 : block_paid - rise, all_paid < 0 ? -1 : all_paid - rise,
               recalls_of_nodes(), ring.dut.n_pays);
      if (block_paid < 0) fail($sformatf("the block still holds B=%0d mW %0d cycles after the recall began", ring.dut.borrowed, 24 * period));
      if (all_paid < 0)
        fail($sformatf("the instances still lend %0d mW and claim %0d mW %0d cycles after the recall began",
                       ring.lent_by_nodes(), ring.claims_of_nodes(), 24 * period));
      if (ring.dut.n_pays == 0) fail("the block paid nothing toward the recall");
      if (block_paid >= 0) begin
        settle(0, "recall", block_paid, -1, target);
        if (target != base) fail($sformatf("the block's limit ended at %0d mW, not its base %0d", target, base));
      end
      no_expiry("recall");
      finish_pool($sformatf(" base=%0d max_borrow=%0d cycles_to_block_paid=%0d cycles_to_every_recall_paid=%0d settling_cycles=%0d overshoot_pct=%0.2f target=%s",
                            base, borrow_max, block_paid < 0 ? -1 : block_paid - rise, all_paid < 0 ? -1 : all_paid - rise,
                            step_settling[0], 100.0 * step_overshoot[0], verdict(step_met[0])));
    endtask

    function int recalls_of_nodes();
      int n = 0;
      for (int p = 1; p < ring.N; p++) n += ring.node[p].ev_recall.size();
      return n;
    endfunction
  endclass

  // LOSS: the token is dropped on one hop, and the master's new tokens are dropped at its output
  // until the block's power has settled at its base; then the ring is whole again. Seeds 1 and 2
  // lose the token with the block capped and borrowing, seed 3 with the block idle and lending.
  class test_pool_loss extends tq_pool_test;
    bit lender;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      longint reached, loss, bound, back, limit, a0, a1;
      int target, lost_hop, held, expiries_before;
      longint visits;
      string reach = "", role;
      bit [31:0] data;
      tq_log_entry_t log[$];
      lender = seed % 3 == 0;
      role = lender ? "lender" : "borrower";
      prepare();
      place_block(lender);
      if (lender) begin
        cfg.req_rate = 0;
        peers(140);
      end
      start_ring();
      join_pool();
      if (lender) begin
        limit = now() + 24 * period;
        while (ring.dut.limit() > shadow.floor_mw && now() < limit) wait_cycles(16);
        wait_cycles(period);
      end else begin
        borrow_full(reached);
        wait_cycles(3 * period);
      end

      // the token is lost just after the block on seeds 1 and 3, on another hop on seed 2
      empty_log();
      read_main(REG_POOL_TOKENS + 12'h10, data, a0, a1);
      expiries_before = data;
      lost_hop = seed % 3 == 2 ? $urandom_range(11, 1) : 0;
      ring.drop_next = lost_hop;
      limit = now() + 4 * ring.round_trip();
      while (ring.loss_cycle < 0 && now() < limit) wait_cycles(1);
      loss = ring.loss_cycle;
      if (loss < 0) begin
        fail("the token never reached the hop where it is to be lost");
        finish_pool("");
        return;
      end
      ring.cut[master_pos] = 1'b1;
      loss_watch = loss;
      held = lender ? ring.dut.lent : ring.dut.borrowed;
      bound = loss + shadow.lease + shadow.round;
      loss_bound = bound;
      $display("INFO %s token lost on hop %0d in cycle %0d with %0d mW free; block (%s) B=%0d Lt=%0d; instances lend %0d and borrow %0d mW",
               name, lost_hop, loss, ring.lost_free, role, ring.dut.borrowed, ring.dut.lent, ring.lent_by_nodes(),
               ring.borrowed_by_nodes());
      if (held == 0) fail($sformatf("the block held no loan at the loss, so its lease proves nothing (%s)", role));
      wait_cycles(shadow.lease + 2 * shadow.round + 200);

      for (int p = 1; p < ring.N; p++) begin
        longint at = ring.node[p].at_base_from;
        reach = {reach, $sformatf(" p%0d=%0d", p, at < 0 ? -1 : at - loss)};
        if (at < 0 || at > bound)
          fail($sformatf("model instance %0d was not back at its base %0d within POOL_LEASE + POOL_ROUND of the loss (at %0d)",
                         p, ring.node[p].cfg.base, at));
      end
      $display("MEASURED pool_loss %s cycles_to_base_after_loss block=%0d block_read=%0d%s (bound POOL_LEASE + POOL_ROUND = %0d)",
               role, ring.dut_at_base < 0 ? -1 : ring.dut_at_base - loss, first_base_read < 0 ? -1 : first_base_read - loss,
               reach, shadow.lease + shadow.round);
      if (ring.dut_at_base < 0 || ring.dut_at_base > bound)
        fail($sformatf("the account of the block reaches its base in cycle %0d, after cycle %0d", ring.dut_at_base, bound));
      if (first_base_read < 0) fail($sformatf("POOL_LIMIT never read the base %0d after the loss", base));
      if (late_reads > 0)
        fail($sformatf("%0d reads of POOL_LIMIT after cycle %0d did not show the base %0d", late_reads, bound, base));
      if (!lender && (ring.dut.ev_expiry.size() != 1 || ring.dut.expiry_value[0] != held))
        fail($sformatf("the account expects %0d lease expiries of the block, the first dropping %0d, against one dropping B=%0d",
                       ring.dut.ev_expiry.size(), ring.dut.ev_expiry.size() > 0 ? ring.dut.expiry_value[0] : 0, held));
      if (lender) no_expiry("lender after the loss");

      // exactly one expiry with the dropped B for a borrower, none for a lender
      read_main(REG_POOL_TOKENS + 12'h10, data, a0, a1);
      $display("MEASURED pool_loss %s POOL_EXPIRIES before=%0d after=%0d", role, expiries_before, data);
      if (int'(data) != expiries_before + (lender ? 0 : 1))
        fail($sformatf("POOL_EXPIRIES went from %0d to %0d over the loss of a %s, expected %0d more", expiries_before,
                       data, role, lender ? 0 : 1));
      read_log(log);
      check_log("loss", log, 7, lender ? 0 : 1, lender ? 0 : held);

      // a capped block settles at its base; an idle one stays below it
      if (lender) begin
        real worst = 0.0;
        wait_cycles(4 * period);
        for (int k = 0; k < 4; k++) begin
          real m = pwr.dram.mean_mw(ring.dut_at_base + k * period, ring.dut_at_base + (k + 1) * period);
          if (m > worst) worst = m;
        end
        $display("MEASURED pool_loss lender highest_period_mean_after_base=%0.1f mW base=%0d", worst, base);
        if (worst > 1.03 * base) fail($sformatf("the idle block drew %0.1f mW in a period, above its base %0d", worst, base));
        target = ring.dut.limit();
      end else
        settle(1, "loss", ring.dut_at_base, -1, target);
      if (target != base) fail($sformatf("the block's limit ended at %0d mW, not its base %0d", target, base));

      // the ring is whole again and a new token reaches the block
      loss_bound = -1;
      visits = ring.dut.tokens_seen;
      ring.cut[master_pos] = 1'b0;
      back = now();
      limit = now() + shadow.lease + 2 * shadow.round + 4 * ring.round_trip();
      while (ring.dut.tokens_seen == visits && now() < limit) wait_cycles(4);
      $display("MEASURED pool_loss new_token_at_block_cycles_after_repair=%0d epoch=%0d", now() - back, ring.dut.epoch);
      if (ring.dut.tokens_seen == visits) fail("no new token reached the block after the ring was repaired");
      wait_cycles(8 * ring.round_trip());

      finish_pool($sformatf(" role=%s base=%0d held=%0d lost_hop=%0d loss_cycle=%0d block_to_base_cycles=%0d block_read_base_cycles=%0d bound=%0d instances_to_base_cycles%s settling_cycles=%0d target=%s",
                            role, base, held, lost_hop, loss, ring.dut_at_base < 0 ? -1 : ring.dut_at_base - loss,
                            first_base_read < 0 ? -1 : first_base_read - loss, shadow.lease + shadow.round, reach,
                            lender ? -1 : step_settling[1], lender ? "idle" : verdict(step_met[1])));
    endtask
  endclass

  // LEND: the block borrows, goes idle and lends to capped instances, then is disabled with its
  // budget lent and drains
  class test_pool_lend extends tq_pool_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      longint reached, idle_at, returned = -1, at_floor = -1, off_at, drained = -1, limit;
      longint forwards;
      int lent_at_off;
      prepare();
      place_block(1'b1);
      start_ring();
      join_pool();
      borrow_full(reached);

      // the block goes idle and the instances are capped
      idle_at = now();
      cfg.req_rate = 0;
      peers(140);
      limit = now() + 24 * period;
      while (at_floor < 0 && now() < limit) begin
        wait_cycles(4);
        if (returned < 0 && ring.dut.borrowed == 0) returned = now();
        if (ring.dut.limit() == shadow.floor_mw) at_floor = now();
      end
      $display("MEASURED pool_lend idle_cycle=%0d borrowed_returned_after=%0d at_floor_after=%0d floor=%0d base=%0d lent=%0d",
               idle_at, returned < 0 ? -1 : returned - idle_at, at_floor < 0 ? -1 : at_floor - idle_at, shadow.floor_mw,
               base, ring.dut.lent);
      if (returned < 0) fail("the idle block never returned its borrowed budget");
      if (at_floor < 0)
        fail($sformatf("the idle block did not lend down to its floor %0d (limit %0d)", shadow.floor_mw, ring.dut.limit()));
      if (ring.dut.floor_checked == 0) fail("no lend of the block was checked against its floor");
      wait_cycles(4 * period);

      // disabled with its budget lent: a drain that asks it back through the recall amount
      lent_at_off = ring.dut.lent;
      shadow.enable = 1'b0;
      commit_pool();
      off_at = env.commit_cycle + 1;
      limit = now() + 24 * period;
      while (drained < 0 && now() < limit) begin
        wait_cycles(4);
        if (ring.dut.lent == 0 && ring.dut.borrowed == 0) drained = now();
      end
      forwards = ring.dut.n_forwards;
      wait_cycles(8 * ring.round_trip());
      $display("MEASURED pool_lend drain lent_at_disable=%0d cycles_to_drained=%0d recalls=%0d takebacks=%0d tokens_forwarded_after=%0d",
               lent_at_off, drained < 0 ? -1 : drained - off_at, ring.dut.ev_recall.size(), ring.dut.n_takebacks,
               ring.dut.n_forwards - forwards);
      $display("MEASURED pool_lend POOL_STATUS_reads_with_DRAIN=%0d", drain_reads);
      if (lent_at_off == 0) fail("nothing was lent when pooling was disabled, so the drain proves nothing");
      if (drain_reads == 0) fail("no read of POOL_STATUS showed DRAIN during the drain");
      if (drained < 0) fail($sformatf("the block still lends %0d mW %0d cycles after pooling was disabled", ring.dut.lent, 24 * period));
      if (ring.dut.n_forwards == forwards) fail("the disabled block forwarded no token after its drain");
      no_expiry("lend");
      finish_pool($sformatf(" base=%0d floor=%0d max_borrow=%0d returned_after=%0d at_floor_after=%0d lent_at_disable=%0d drained_after=%0d",
                            base, shadow.floor_mw, borrow_max, returned < 0 ? -1 : returned - idle_at,
                            at_floor < 0 ? -1 : at_floor - idle_at, lent_at_off, drained < 0 ? -1 : drained - off_at));
    endtask
  endclass

  // REGISTERS: readouts, the eight counters, the event log and the two interrupts, with the block
  // as master
  class test_pool_regs extends tq_pool_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      bit [31:0] data;
      longint a0, a1, limit, first_issue, expiry_at, issue_at, unknown_mark;
      int dropped_before;
      tq_log_entry_t log[$];

      start_pool();
      master_pos = 0;
      base = 2000;
      borrow_max = 2 * shadow.step;
      shadow.max_borrow = borrow_max;
      shadow.floor_mw = base - shadow.step - 50;
      place_nodes(base);
      ring.start(now(), -1);
      polling = 1'b1;

      // just out of reset: rejoin at min(POOL_FLOOR, PWR_LIMIT), which is 0
      read_main(REG_POOL_STATUS, data, a0, a1);
      void'(check_read(READ_STATUS, data, a0, a1));
      if (data[4] !== 1'b1) fail($sformatf("POOL_STATUS reads %h just after reset, REJOIN must be 1", data));
      read_main(REG_POOL_LIMIT, data, a0, a1);
      void'(check_read(READ_LIMIT, data, a0, a1));

      // out of rejoin by its time-out, then enabled with no token on the ring and nothing borrowed
      limit = now() + shadow.lease + 2 * shadow.round + 100;
      while (ring.dut.rejoin && now() < limit) wait_cycles(4);
      if (ring.dut.rejoin) fail("the account of the block never left rejoin");
      take_apb();
      program_weights();
      program_loop(base);
      starve_bound = 0;
      env.starve_bound = 65535;
      reg_write(REG_STARVE_BOUND, 32'hFFFF);
      reg_write(REG_MODE, 32'h4);
      shadow.enable = 1'b1;
      write_pool();
      reg_commit();
      main_apb = 1'b0;
      clear_events();
      cfg.req_rate = 0;
      start_telemetry();
      traffic(64'd10_000_000);
      peers(140);
      wait_cycles(shadow.lease + shadow.round + 64);
      no_lease_event("pooling enabled with no loan");

      // the block becomes the master; its first issue comes POOL_LEASE + 2 x POOL_ROUND after the
      // commit, and its lease runs out on the way without a loan
      shadow.master = 1'b1;
      commit_pool();
      clear_events();

      limit = now() + shadow.lease + 2 * shadow.round + 400;
      while (ring.dut.ev_issue.size() == 0 && now() < limit) wait_cycles(4);
      wait_cycles(16);
      if (ring.dut.ev_issue.size() == 0) begin
        fail("the block never issued a token as master");
        finish_pool("");
        return;
      end
      first_issue = ring.dut.ev_issue[0];
      $display("MEASURED pool_regs first_issue_cycle=%0d cycles_after_commit=%0d epoch=%0d", first_issue,
               first_issue - env.commit_cycle, ring.dut.issue_epoch[0]);
      check_irq("first issue", INT_POOL_REGEN, first_issue);
      read_log(log);
      check_log("first issue", log, 8, 1, ring.dut.issue_epoch[0]);
      check_log("first issue", log, 7, 0, 0);
      clear_events();

      // idle: the block lends down to its floor to the capped instances
      limit = now() + 12 * period;
      while (ring.dut.limit() > shadow.floor_mw && now() < limit) wait_cycles(16);
      $display("MEASURED pool_regs idle lent=%0d limit=%0d lends=%0d cycles=%0d", ring.dut.lent, ring.dut.limit(),
               ring.dut.ev_lend.size(), now() - first_issue);
      if (ring.dut.lent == 0) fail("the idle block lent nothing");

      // busy: the block recalls its budget
      cfg.req_rate = 100;
      limit = now() + 16 * period;
      while (ring.dut.lent > 0 && now() < limit) wait_cycles(16);
      $display("MEASURED pool_regs busy recalls=%0d lent=%0d", ring.dut.ev_recall.size(), ring.dut.lent);
      if (ring.dut.ev_recall.size() == 0) fail("the busy block raised no recall");
      if (ring.dut.lent > 0) fail($sformatf("the busy block still lends %0d mW", ring.dut.lent));

      // the instances go idle and lend; the block borrows
      peers(IDLE_PCT);
      limit = now() + 16 * period;
      while (ring.dut.borrowed < borrow_max && now() < limit) wait_cycles(16);
      $display("MEASURED pool_regs borrowed=%0d borrows=%0d", ring.dut.borrowed, ring.dut.ev_borrow.size());
      if (ring.dut.ev_borrow.size() == 0) fail("the block borrowed nothing");

      // flits of other types, after a load of POOL_UNKNOWN
      write_main(REG_POOL_UNKNOWN, 32'd1000);
      unknown_mark = ring.dut.ev_unknown.size();
      ring.inject.push_back(32'h0000_1234);
      ring.inject.push_back(32'h8000_0001);
      ring.inject.push_back(32'hC000_0002);
      wait_cycles(4 * ring.round_trip());
      read_main(REG_POOL_UNKNOWN, data, a0, a1);
      $display("MEASURED pool_regs POOL_UNKNOWN=%0d after a load of 1000 and %0d flits", data,
               ring.dut.ev_unknown.size() - unknown_mark);
      if (data != 1000 + ring.dut.ev_unknown.size() - unknown_mark)
        fail($sformatf("POOL_UNKNOWN reads %0d, expected 1000 plus the %0d flits since the load", data,
                       ring.dut.ev_unknown.size() - unknown_mark));
      if (ring.stray_removed < 3) fail($sformatf("only %0d of the 3 flits of other types left the block", ring.stray_removed));

      // a second token, of another epoch, is dropped by the master
      dropped_before = ring.dut.ev_dropped.size();
      ring.inject.push_back(tq_token((ring.dut.epoch + 5) % 16, 0, 0));
      wait_cycles(2 * ring.round_trip());
      if (ring.dut.ev_dropped.size() != dropped_before + 1)
        fail("the master did not drop a token of another epoch");

      // the block's output is cut: its lease ends, then it issues a new token once the ring is whole
      clear_events();
      ring.cut[0] = 1'b1;
      limit = now() + shadow.lease + 2 * ring.round_trip();
      while (ring.dut.ev_expiry.size() == 0 && now() < limit) wait_cycles(4);
      if (ring.dut.ev_expiry.size() == 0) begin
        fail("the account never reached the block's lease expiry");
        finish_pool("");
        return;
      end
      expiry_at = ring.dut.ev_expiry[0];
      wait_cycles(8);
      check_irq("lease expiry", INT_POOL_LEASE, expiry_at);
      write_main(REG_INT_STATUS, 32'h1 << INT_POOL_LEASE);
      ring.cut[0] = 1'b0;
      limit = now() + 2 * shadow.round + 200;
      while (ring.dut.ev_issue.size() < 2 && now() < limit) wait_cycles(4);
      wait_cycles(2 * ring.round_trip());
      if (ring.dut.ev_issue.size() < 2) begin
        fail("the block issued no new token after its lease ended");
        finish_pool("");
        return;
      end
      issue_at = ring.dut.ev_issue[1];
      $display("MEASURED pool_regs lease_expiry_cycle=%0d dropped_borrow=%0d issue_cycle=%0d issue_after_expiry=%0d epoch=%0d",
               expiry_at, ring.dut.expiry_value[0], issue_at, issue_at - expiry_at, ring.dut.issue_epoch[1]);
      if (ring.dut.expiry_value[0] == 0) fail("the lease expired with nothing borrowed, so its value proves nothing");
      check_irq("second issue", INT_POOL_REGEN, issue_at);
      read_log(log);
      check_log("lease expiry", log, 7, 1, ring.dut.expiry_value[0]);
      check_log("second issue", log, 8, 1, ring.dut.issue_epoch[1]);
      int_status_clear();

      // readouts at a quiet time and the counters against the ring
      wait_cycles(8 * ring.round_trip());
      for (int k = 0; k < 3; k++) begin
        read_main(k == 0 ? REG_POOL_LOAN : k == 1 ? REG_POOL_LIMIT : REG_POOL_STATUS, data, a0, a1);
        $display("MEASURED pool_regs %s", read_image(tq_pool_read_e'(k == 0 ? READ_LOAN : k == 1 ? READ_LIMIT : READ_STATUS), data));
        void'(check_read(tq_pool_read_e'(k == 0 ? READ_LOAN : k == 1 ? READ_LIMIT : READ_STATUS), data, a0, a1));
      end
      unknown_offset = 1000 - unknown_mark;
      finish_pool($sformatf(" first_issue=%0d expiry=%0d expiry_value=%0d second_issue=%0d tokens=%0d lends=%0d borrows=%0d recalls=%0d expiries=%0d regens=%0d dropped=%0d unknown=%0d",
                            first_issue, expiry_at, ring.dut.expiry_value[0], issue_at, ring.dut.ev_token.size(),
                            ring.dut.ev_lend.size(), ring.dut.ev_borrow.size(), ring.dut.ev_recall.size(),
                            ring.dut.ev_expiry.size(), ring.dut.ev_issue.size(), ring.dut.ev_dropped.size(),
                            ring.dut.ev_unknown.size()));
    endtask

    // Log emptied, the two pool causes cleared and enabled on irq_o
    task clear_events();
      take_apb();
      reg_write(REG_LOG_STATUS, 32'h1);
      reg_write(REG_INT_ENABLE, 32'h0);
      reg_write(REG_INT_STATUS, (32'h1 << INT_POOL_LEASE) | (32'h1 << INT_POOL_REGEN));
      reg_write(REG_INT_ENABLE, (32'h1 << INT_POOL_LEASE) | (32'h1 << INT_POOL_REGEN));
      main_apb = 1'b0;
    endtask

    // A lease that ran out with B = 0 raises no event at all
    task no_lease_event(string what);
      bit [31:0] data;
      longint a0, a1;
      tq_log_entry_t log[$];
      no_expiry(what);
      read_main(REG_POOL_TOKENS + 12'h10, data, a0, a1);
      $display("MEASURED pool_regs %s POOL_EXPIRIES=%0d", what, data);
      if (data != 0) fail($sformatf("%s: POOL_EXPIRIES reads %0d, expected 0", what, data));
      read_main(REG_INT_STATUS, data, a0, a1);
      if (data[INT_POOL_LEASE]) fail($sformatf("%s: INT_STATUS.POOL_LEASE is set (INT_STATUS=%h)", what, data));
      if (pwr.irq_rise_after(commit_seen + 8) >= 0)
        fail($sformatf("%s: irq_o rose in cycle %0d with only the pool causes enabled", what,
                       pwr.irq_rise_after(commit_seen + 8)));
      read_log(log);
      check_log(what, log, 7, 0, 0);
    endtask

    // The cause is set, and irq_o rises, two cycles after the statistics see the event, which is
    // three after the pool's own
    task check_irq(string what, int cause, longint event_cycle);
      bit [31:0] data;
      longint a0, a1;
      int rise = pwr.irq_rise_after(event_cycle - 8);
      read_main(REG_INT_STATUS, data, a0, a1);
      $display("MEASURED pool_regs %s event_cycle=%0d irq_rise=%0d INT_STATUS=%h", what, event_cycle, rise, data);
      if (!data[cause]) fail($sformatf("%s: INT_STATUS bit %0d is not set (INT_STATUS=%h)", what, cause, data));
      if (rise != event_cycle + 2)
        fail($sformatf("%s in cycle %0d: irq_o rose in cycle %0d, expected %0d", what, event_cycle, rise, event_cycle + 2));
    endtask

    task int_status_clear();
      bit [31:0] data;
      longint a0, a1;
      write_main(REG_INT_STATUS, (32'h1 << INT_POOL_LEASE) | (32'h1 << INT_POOL_REGEN));
      read_main(REG_INT_STATUS, data, a0, a1);
      if (data[INT_POOL_LEASE] || data[INT_POOL_REGEN])
        fail($sformatf("INT_STATUS reads %h after a W1C of the two pool causes", data));
      write_main(REG_INT_ENABLE, 32'h0);
    endtask

  endclass

  // MASTER RISE: the block alone on a ring of four register stages borrows from its one token and
  // is made the master at a random point of the token's round. Every round starts from a new
  // token, until the rise has landed in each of the eight cycles of a round.
  class test_pool_master_rise extends tq_pool_test;
    localparam int STAGES = 4;
    localparam int ROUND = 4 + STAGES;    // cycles of one trip round the ring
    localparam int FREE = 6000;           // F of every token put on the ring
    localparam int LIMIT_MW = 3000;
    localparam int TELEMETRY_MW = 4500;
    localparam int TELEMETRY_JITTER = 20;  // keeps the samples from reading as stuck
    localparam int SAMPLE_CYCLES = 64;
    localparam int MIN_ROUNDS = 24, MAX_ROUNDS = 64;

    // ring
    bit [FLIT_W-1:0] staged[longint];     // by the cycle the flit reaches the block's input
    bit [FLIT_W-1:0] arrived[longint];    // by arrival cycle, until the cycle it is due out
    bit [FLIT_W-1:0] put_on[$];           // tokens waiting for the input
    longint arrivals[$], exits[$], drops[$];  // drops by decision cycle
    int exit_free[longint], arrival_free[longint];
    longint borrow_seen = -1;             // exit of a visit that lowered F
    int start_sum;                        // B - Lt when the next token goes on
    int loan;                             // B - Lt as the last visit left it
    int loan_read[longint];               // B - Lt a visit reads, by the token's arrival

    // F of the token as last seen on the ring, and the bound on F + B - Lt, from the cycle of
    // the register state they describe
    longint free_from[$], bound_from[$];
    int free_value[$], bound_value[$];

    // readouts
    longint loan_reads, sum_errors;
    int last_lent;
    bit telemetry_on;
    longint next_sample;

    int phase_hits[ROUND];

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      bucket_len = 4;
      period = 256;
    endfunction

    // ONE-TOKEN RING
    task run_loop();
      forever begin
        @(env.tick);
        loop_step(env.cycle - 1);
      end
    endtask

    function void loop_step(longint c);
      bit valid = 1'b0;
      bit [FLIT_W-1:0] data = '0;

      // the block's output
      if (ring_vif.out_valid === 1'bx || (ring_vif.out_valid === 1'b1 && $isunknown(ring_vif.out_data)))
        fail($sformatf("pool_valid_o or the flit on pool_data_o is unknown in cycle %0d", c));
      if (ring_vif.out_valid === 1'b1) begin
        staged[c + longint'(STAGES)] = ring_vif.out_data;
        if (!arrived.exists(c - 4)) begin
          fail($sformatf("flit %h out in cycle %0d with none in four cycles before", ring_vif.out_data, c));
        end else begin
          if (!tq_is_token(ring_vif.out_data) || tq_flit_epoch(ring_vif.out_data) != tq_flit_epoch(arrived[c - 4]))
            fail($sformatf("token %h in cycle %0d left as %h in cycle %0d", arrived[c - 4], c - 4,
                           ring_vif.out_data, c));
          if (tq_flit_free(ring_vif.out_data) < tq_flit_free(arrived[c - 4]) && borrow_seen < 0) borrow_seen = c;
          loan += tq_flit_free(arrived[c - 4]) - tq_flit_free(ring_vif.out_data);
        end
        exits.push_back(c);
        exit_free[c] = tq_flit_free(ring_vif.out_data);
        free_from.push_back(c);
        free_value.push_back(tq_flit_free(ring_vif.out_data));
      end else if (arrived.exists(c - 4)) begin
        drops.push_back(c - 3);
      end
      if (arrived.exists(c - 4)) arrived.delete(c - 4);

      // the block's input
      if (staged.exists(c)) begin
        valid = 1'b1;
        data = staged[c];
        staged.delete(c);
      end else if (put_on.size() > 0) begin
        valid = 1'b1;
        data = put_on.pop_front();
        loan = start_sum;
        free_from.push_back(c);
        free_value.push_back(tq_flit_free(data));
        bound_from.push_back(c);
        bound_value.push_back(start_sum + tq_flit_free(data));
      end
      ring_vif.in_valid = valid;
      ring_vif.in_data = data;
      if (valid) begin
        arrived[c] = data;
        arrivals.push_back(c);
        arrival_free[c] = tq_flit_free(data);
        loan_read[c] = loan;
      end
    endfunction

    // Puts a token on the ring once it is empty and returns its arrival cycle
    task put_token(int epoch, output longint at);
      int mark = arrivals.size();
      put_on.push_back(tq_token(epoch, FREE, 0));
      while (arrivals.size() == mark) wait_cycles(1);
      at = arrivals[mark];
      $display("INFO %s token of epoch %0d with F=%0d on the ring in cycle %0d", name, epoch, FREE, at);
    endtask

    function int ledger_at(longint from[$], int value[$], longint x, output bit found);
      found = 1'b0;
      for (int i = from.size() - 1; i >= 0; i--) begin
        if (from[i] <= x) begin
          found = 1'b1;
          return value[i];
        end
      end
      return 0;
    endfunction

    function longint last_arrival_upto(longint x);
      for (int i = arrivals.size() - 1; i >= 0; i--) if (arrivals[i] <= x) return arrivals[i];
      return -1;
    endfunction

    // The loan read by the visit of the token that arrived in t. The block never holds B and Lt
    // together, so B follows from B - Lt.
    function int borrowed_read(longint t);
      if (!loan_read.exists(t) || loan_read[t] < 0) return 0;
      return loan_read[t];
    endfunction

    // What a visit met by the rise in its second cycle hands back into the token from the loan
    // it read. F rises by the hand-back plus any lend, and the lend is the part above the loan.
    task handed_back(longint t, output int returned);
      longint limit = now() + 2 * ROUND;
      returned = 0;
      while (!exit_free.exists(t + 4) && now() < limit) wait_cycles(1);
      if (!exit_free.exists(t + 4) || exit_free[t + 4] <= arrival_free[t]) return;
      returned = exit_free[t + 4] - arrival_free[t];
      if (returned > borrowed_read(t)) returned = borrowed_read(t);
    endtask

    // TELEMETRY
    task run_telemetry();
      forever begin
        @(pwr.tick);
        if (!telemetry_on || pwr.cycle < next_sample) continue;
        pwr.pvif.pwr_valid = 1'b1;
        pwr.pvif.pwr_sample = MW_W'(TELEMETRY_MW - TELEMETRY_JITTER + $urandom_range(2 * TELEMETRY_JITTER));
        pwr.pvif.pwr_status = '0;
        next_sample = pwr.cycle + longint'(SAMPLE_CYCLES);
      end
    endtask

    // READOUTS
    // A read shows B and Lt of some cycle from two before the access to its end. F + B - Lt must
    // be within the bound for one of those cycles.
    function void check_loan(bit [31:0] data, longint a0, longint a1, string what);
      int b = int'(data[12:0]), lt = int'(data[31:16]);
      bit ok = 1'b0, checked = 1'b0;
      string seen = "";
      for (longint x = a0 - 2; x <= a1; x++) begin
        bit has_free, has_bound;
        int f = ledger_at(free_from, free_value, x, has_free);
        int bound = ledger_at(bound_from, bound_value, x, has_bound);
        if (!has_free || !has_bound) continue;
        checked = 1'b1;
        ok |= f + b - lt <= bound;
        seen = {seen, $sformatf(" [%0d: F=%0d bound=%0d]", x, f, bound)};
      end
      last_lent = lt;
      if (!checked) return;
      loan_reads++;
      if (!ok) begin
        sum_errors++;
        if (sum_errors <= 10)
          fail($sformatf("%s: POOL_LOAN read in cycles %0d..%0d gives B=%0d Lt=%0d, so F + B - Lt is above its bound in every cycle the read can show:%s",
                         what, a0, a1, b, lt, seen));
      end
    endfunction

    task poll_loan();
      forever begin
        bit [31:0] data;
        longint a0, a1;
        if (!polling || main_apb || env.stop) begin
          wait_cycles(1);
          continue;
        end
        lull_apb = 1'b1;
        a0 = now();
        reg_read(REG_POOL_LOAN, data);
        a1 = now();
        lull_apb = 1'b0;
        check_loan(data, a0, a1, "poll");
        wait_cycles(1);
      end
    endtask

    task read_loan(string what, output int borrowed, output int lent);
      bit [31:0] data;
      longint a0, a1;
      read_main(REG_POOL_LOAN, data, a0, a1);
      check_loan(data, a0, a1, what);
      borrowed = int'(data[12:0]);
      lent = int'(data[31:16]);
    endtask

    task commit_ctrl(bit master, output longint active);
      take_apb();
      shadow.master = master;
      reg_write(REG_POOL_CTRL, {30'd0, master, 1'b1});
      reg_commit();
      active = env.commit_cycle + 1;
      if (master) begin
        bit has_free;
        longint t = last_arrival_upto(active);
        int returned = 0;
        if (t >= 0 && active - t == 3) handed_back(t, returned);
        bound_from.push_back(active + 1);
        bound_value.push_back(ledger_at(free_from, free_value, active, has_free) + returned);
      end
      main_apb = 1'b0;
    endtask

    // SET-UP
    task program_block();
      take_apb();
      program_weights();
      reg_write(REG_WINDOW, 32'(bucket_len));
      reg_write(REG_EST_PERIOD, 32'(period));
      starve_bound = 1024;
      env.starve_bound = starve_bound;
      reg_write(REG_STARVE_BOUND, 32'(starve_bound));
      reg_write(REG_PWR_LIMIT, 32'(LIMIT_MW));
      reg_write(REG_MODE, 32'h4);
      shadow.step = 400;
      shadow.margin = 0;
      shadow.max_borrow = 4000;
      shadow.floor_mw = 0;
      shadow.lease = 60000;
      shadow.round = 16;
      shadow.enable = 1'b1;
      shadow.master = 1'b0;
      write_pool();
      reg_commit();
      main_apb = 1'b0;
    endtask

    // Rejoin: a token of epoch 3 is dropped, a token of epoch 5 is taken
    task rejoin();
      bit [31:0] data;
      longint a0, a1, at;
      int b, lt;
      put_token(3, at);
      wait_cycles(6);
      if (drops.size() == 0 || drops[$] != at + 1) fail($sformatf("the first token after reset, in cycle %0d, was not dropped", at));
      read_main(REG_POOL_STATUS, data, a0, a1);
      if (!data[4]) fail($sformatf("POOL_STATUS reads %h after the first token, REJOIN must be 1", data));
      read_loan("rejoin", b, lt);
      if (b != 0 || lt != 0) fail($sformatf("POOL_LOAN gives B=%0d Lt=%0d in rejoin", b, lt));
      start_sum = b - lt;
      put_token(5, at);
      wait_cycles(6);
      if (!exit_free.exists(at + 4)) fail($sformatf("the second token after reset, in cycle %0d, was not taken", at));
      read_main(REG_POOL_STATUS, data, a0, a1);
      if (data[4] || data[3:0] != 4'd5)
        fail($sformatf("POOL_STATUS reads %h after the second token, expected REJOIN 0 and epoch 5", data));
    endtask

    // One round: wait for a borrow, then the rise, then the checks
    task rise_round(int round, longint token_at, output bit stop);
      longint limit, rise, fall, t, visit_exit;
      int phase, b, lt, lt_before, drops_before, loan_in;
      bit [31:0] data;
      longint a0, a1;
      stop = 1'b0;
      borrow_seen = -1;
      limit = now() + 16 * period;
      while (borrow_seen < 0 && now() < limit) wait_cycles(1);
      if (borrow_seen < 0) begin
        fail($sformatf("round %0d: the block borrowed nothing from the token of cycle %0d in %0d cycles", round,
                       token_at, 16 * period));
        stop = 1'b1;
        return;
      end
      wait_cycles($urandom_range(2 * ROUND - 1, 0));

      lt_before = last_lent;
      drops_before = drops.size();
      commit_ctrl(1'b1, rise);
      t = last_arrival_upto(rise);
      phase = t < 0 ? -1 : int'(rise - t);
      if (phase < 0 || phase >= ROUND) begin
        fail($sformatf("round %0d: no token arrived in the round before the rise in cycle %0d", round, rise));
        stop = 1'b1;
        return;
      end
      phase_hits[phase]++;
      while (now() < rise + 2 * ROUND) wait_cycles(1);

      // the master drops every token it decides on from the rise
      foreach (exits[i])
        if (exits[i] > rise + 2)
          fail($sformatf("round %0d: token out in cycle %0d, after the rise in cycle %0d", round, exits[i], rise));
      if (staged.size() > 0 || drops.size() != drops_before + 1)
        fail($sformatf("round %0d: %0d tokens dropped and %0d still on the ring after the rise in cycle %0d", round,
                       drops.size() - drops_before, staged.size(), rise));

      // the loan is gone. A visit the rise met ends without one and reads none when the rise
      // came in its first cycle.
      read_loan($sformatf("round %0d after the rise", round), b, lt);
      if (b != 0)
        fail($sformatf("round %0d: POOL_LOAN gives B=%0d after the rise in cycle %0d, %0d cycles after the token arrived",
                       round, b, rise, phase));
      visit_exit = t + 4;
      loan_in = phase == 3 ? borrowed_read(t) : 0;
      if ((phase == 2 || phase == 3) && !exit_free.exists(visit_exit))
        fail($sformatf("round %0d: the token of cycle %0d, taken before the rise in cycle %0d, did not leave", round, t,
                       rise));
      if ((phase == 2 || phase == 3) && exit_free.exists(visit_exit) &&
          exit_free[visit_exit] + b - lt > arrival_free[t] + loan_in - lt_before) begin
        string which = "second";
        if (phase == 2) which = "first";
        fail($sformatf("round %0d: the visit of the token of cycle %0d, with the rise in its %s cycle, changed F + B - Lt from %0d + %0d - %0d to %0d + %0d - %0d",
                       round, t, which, arrival_free[t], loan_in, lt_before, exit_free[visit_exit], b, lt));
      end
      read_main(REG_POOL_LIMIT, data, a0, a1);
      if ($signed(data[17:0]) != LIMIT_MW - lt)
        fail($sformatf("round %0d: POOL_LIMIT reads %0d after the rise, expected %0d", round, $signed(data[17:0]),
                       LIMIT_MW - lt));
      $display("INFO %s round %0d: borrow seen in cycle %0d, rise in cycle %0d, %0d cycles after the token arrived in cycle %0d with F=%0d and B - Lt=%0d, out with F=%0d; B=%0d Lt=%0d after it",
               name, round, borrow_seen, rise, phase, t, arrival_free[t], loan_read.exists(t) ? loan_read[t] : 0,
               exit_free.exists(visit_exit) ? exit_free[visit_exit] : -1, b, lt);

      commit_ctrl(1'b0, fall);
      read_loan($sformatf("round %0d before its token", round), b, lt);
      start_sum = b - lt;
      foreach (phase_hits[p]) if (phase_hits[p] == 0) return;
      stop = round + 1 >= MIN_ROUNDS;
    endtask

    virtual task body();
      longint at;
      bit stop;
      int rounds = 0;
      string hits = "";
      start_pwr();
      fork
        run_loop();
        run_telemetry();
        poll_loan();
      join_none
      program_block();
      pwr.sync_hot = 1'b1;
      pwr.temp.enabled = 1'b1;
      telemetry_on = 1'b1;
      traffic(64'd10_000_000);

      rejoin();
      polling = 1'b1;
      at = arrivals[$];
      while (rounds < MAX_ROUNDS) begin
        rise_round(rounds, at, stop);
        rounds++;
        if (stop) break;
        wait_cycles($urandom_range(ROUND - 1, 0));
        put_token((5 + rounds) % 16, at);
      end

      polling = 1'b0;
      wait_cycles(16);
      foreach (phase_hits[p]) begin
        hits = {hits, $sformatf(" %0d", phase_hits[p])};
        if (phase_hits[p] == 0) fail($sformatf("no rise landed %0d cycles after a token's arrival in %0d rounds", p, rounds));
      end
      if (loan_reads < 100) fail($sformatf("only %0d POOL_LOAN reads were checked against the bound", loan_reads));
      $display("SUMMARY %s seed=%0d rounds=%0d rises_by_cycle_after_arrival%s loan_reads=%0d sum_errors=%0d tokens=%0d dropped=%0d",
               name, seed, rounds, hits, loan_reads, sum_errors, arrivals.size(), drops.size());
      env.stop = 1'b1;
      wait_traffic();
      check_model();
    endtask
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_pool_borrow t1;
    test_pool_recall t2;
    test_pool_loss t3;
    test_pool_lend t4;
    test_pool_regs t5;
    test_pool_master_rise t6;
    case (name)
      "pool_borrow": begin t1 = new(name, vif, avif, seed); return t1; end
      "pool_recall": begin t2 = new(name, vif, avif, seed); return t2; end
      "pool_loss": begin t3 = new(name, vif, avif, seed); return t3; end
      "pool_lend": begin t4 = new(name, vif, avif, seed); return t4; end
      "pool_regs": begin t5 = new(name, vif, avif, seed); return t5; end
      "pool_master_rise": begin t6 = new(name, vif, avif, seed); return t6; end
      default: return null;
    endcase
  endfunction
endpackage
