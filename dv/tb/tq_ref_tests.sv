package tq_ref_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;

  // REFRESH GUARD MONITOR
  // Runs its own guard model from the PHY lanes and the responses, and compares the three hint
  // ports with it in every cycle. Throttle leave-outs are told apart from the other outcomes with
  // the hold, order and width rules, the reset window of activate timing and the model's RAA block.
  class tq_ref_monitor extends tq_port_monitor;
    tq_ref_guard_model m = new();

    longint released = -1;
    bit synced;
    tq_leave_rules rules = new();

    // configuration and temperature from a given cycle on
    tq_active_cfg next_cfg;
    bit cfg_pending;
    longint hot_cycle[$];
    int hot_dimm[$];
    bit hot_value[$];

    // statistics
    longint hint_checked, first_cycle_checked;
    longint n_stall, n_stall_col, n_stall_in_pullin, n_raa_left, n_ref_pass, n_ref_in_pullin, n_col_exempt_pass;
    longint n_pullin_rise, n_urgent_rise, n_rfm_pass, n_pre_urgent, n_pre_behind_col;
    int max_pre_offers;

    // precharges offered to an urgent rank: offers decided while it was urgent, by command, and the
    // offer of the latest throttled read or write to each bank
    int pre_urgent_offers[int unsigned];
    longint col_stall_at[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
    bit prev_urgent[NUM_SUBCH][NUM_RANKS], prev_pullin[NUM_SUBCH][NUM_RANKS];
    longint last_rise[NUM_SUBCH][NUM_RANKS];
    int spacing[NUM_DIMMS][$];

    function new(tq_cmd_env env, virtual tq_cmd_if vif);
      super.new(env, vif, "REF");
      clear_history();
    endfunction

    function void clear_history();
      rules.clear();
      foreach (col_stall_at[s, r, b]) col_stall_at[s][r][b] = -1;
      pre_urgent_offers.delete();
      foreach (last_rise[s, r]) begin
        last_rise[s][r] = -1;
        prev_urgent[s][r] = 1'b0;
        prev_pullin[s][r] = 1'b0;
      end
    endfunction

    function void clear_spacing();
      foreach (spacing[d]) spacing[d].delete();
      foreach (last_rise[s, r]) last_rise[s][r] = -1;
    endfunction

    function void set_cfg(tq_active_cfg c);
      next_cfg = c.copy();
      cfg_pending = 1'b1;
    endfunction

    // The DIMM is hot for the guard from cycle c on
    function void hot_from(longint c, int d, bit value);
      hot_cycle.push_back(c);
      hot_dimm.push_back(d);
      hot_value.push_back(value);
    endfunction

    // Outputs are sampled before rst_n is driven in the same step, so the gating of a reset cycle
    // shows one step later: hints read 0 in every step that follows a cycle with rst_n low.
    virtual function void step(longint c);
      if (env.low.exists(c - 1)) begin
        if (vif.hint_urgent !== '0 || vif.hint_pullin !== '0 || vif.hint_rfm !== '0)
          err(c, "hint raised with rst_n low");
        if (!env.low.exists(c)) begin
          released = c;
          synced = 1'b1;
          m.reset();
          cfg_pending = 1'b0;
          clear_history();
          apply_hot(c);
        end
        return;
      end
      if (!synced) return;
      decision(c);
      if (cfg_pending && env.commit_cycle >= released && c - 1 >= env.commit_cycle + 1) begin
        m.trefi = next_cfg.trefi;
        m.postpone = next_cfg.postpone;
        m.pullin = next_cfg.pullin;
        m.pullin_timeout = next_cfg.pullin_timeout;
        m.raaimt = next_cfg.raaimt;
        m.raammt = next_cfg.raammt;
        m.ref_dec = next_cfg.ref_dec;
        cfg_pending = 1'b0;
      end
      apply_hot(c - 1);
      m.end_cycle();
      compare(c);
      if (c == released + 1) begin
        if (vif.hint_urgent !== '1 || vif.hint_rfm !== '1 || vif.hint_pullin !== '0)
          err(c, $sformatf("first cycle after reset: urgent=%h rfm=%h pullin=%h, expected every rank urgent and asking for refresh management",
                           vif.hint_urgent, vif.hint_rfm, vif.hint_pullin));
        first_cycle_checked++;
      end
    endfunction

    function void apply_hot(longint upto);
      while (hot_cycle.size() > 0 && hot_cycle[0] <= upto) begin
        m.hot[hot_dimm[0]] = hot_value[0];
        void'(hot_cycle.pop_front());
        void'(hot_dimm.pop_front());
        void'(hot_value.pop_front());
      end
    endfunction

    // Decision of cycle c - 1: the offer of cycle c - 3 and the responses seen in cycle c
    function void decision(longint c);
      tq_offer o = env.offers.exists(c - LATENCY) ? env.offers[c - LATENCY] : null;
      int n = 0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int i = 0; i < NUM_PASS; i++) begin
          cmd_class_e cls;
          if (vif.phy_valid[s][i] !== 1'b1) continue;
          cls = tq_decode(vif.phy_ca0[s][i]);
          m.passed(s, cls, int'(vif.phy_cs[s][i]), int'(vif.phy_ca0[s][i][CA_BG_LSB+:BG_W]),
                   int'(vif.phy_ca0[s][i][CA_BA_LSB+:BA_W]));
        end
      end
      if (o == null || o.cycle < released) return;
      n = int'(o.cycle - released) + 1;
      env.dram.exempt_check(c, o, vif.sched_accept, n);
      for (int s = 0; s < NUM_SUBCH; s++) outcomes(c, s, o, n);
    endfunction

    function void outcomes(longint c, int s, tq_offer o, int n);
      rules.start_offer();
      for (int j = 0; j < NUM_CAND; j++) begin
        cmd_class_e cls;
        logic [NUM_BANKS-1:0] scope;
        int r, bank;
        bit acc, explained, urgent;
        if (!o.valid[s][j]) continue;
        cls = tq_decode(o.ca0[s][j]);
        scope = tq_scope(cls, o.ca0[s][j]);
        r = int'(o.cs[s][j]);
        bank = int'(o.ca0[s][j][CA_BA_LSB+:BA_W+BG_W]);
        acc = vif.sched_accept[s][j] === 1'b1;
        urgent = m.urgent(s, r);
        explained = rules.take(s, r, scope, acc, n);
        if (cls inside {CLS_PRE_PB, CLS_PRE_SB, CLS_PRE_AB} && urgent && o.cmd[s][j] != null)
          pre_urgent_offers[o.cmd[s][j].id] = pre_urgent_offers.exists(o.cmd[s][j].id) ?
                                              pre_urgent_offers[o.cmd[s][j].id] + 1 : 1;

        if (acc) begin
          if (cls == CLS_ACT && m.raa[s][r][bank] >= m.raammt)
            err(c, $sformatf("ACT sub%0d r%0d bank %0d passed with its RAA count %0d at RAAMMT %0d", s, r,
                             bank, m.raa[s][r][bank], m.raammt));
          if (cls inside {CLS_REF_AB, CLS_REF_SB}) begin
            n_ref_pass++;
            if (m.pullin_req(s, r) && !m.urgent(s, r)) n_ref_in_pullin++;
          end
          if (cls inside {CLS_RFM_AB, CLS_RFM_SB}) n_rfm_pass++;
          if (cls inside {CLS_RD, CLS_WR} && urgent) n_col_exempt_pass++;
          if (cls inside {CLS_PRE_PB, CLS_PRE_SB, CLS_PRE_AB} && urgent && o.cmd[s][j] != null) begin
            tq_cmd x = o.cmd[s][j];
            bit behind = 1'b0;
            for (int b = 0; b < NUM_BANKS; b++)
              if (scope[b] && col_stall_at[s][r][b] >= x.first_offer && x.first_offer >= 0) behind = 1'b1;
            n_pre_urgent++;
            if (behind) n_pre_behind_col++;
            if (pre_urgent_offers[x.id] > max_pre_offers) max_pre_offers = pre_urgent_offers[x.id];
            pre_urgent_offers.delete(x.id);
          end
          continue;
        end
        if (n <= 3 || explained || !(cls inside {CLS_ACT, CLS_RD, CLS_WR})) continue;
        if (cls == CLS_ACT && 8 * (n - 1) + int'(o.slot[s][j]) < 255) continue;
        if (cls == CLS_ACT && m.raa[s][r][bank] >= m.raammt) begin
          n_raa_left++;
          continue;
        end
        m.stalled(s, r);
        n_stall++;
        if (cls inside {CLS_RD, CLS_WR}) begin
          n_stall_col++;
          col_stall_at[s][r][bank] = o.cycle;
          if (m.pullin_req(s, r)) n_stall_in_pullin++;
          if (urgent)
            err(c, $sformatf("%s sub%0d r%0d left out by a throttle while the rank is urgent (pullin=%b)",
                             cls.name(), s, r, m.pullin_req(s, r)));
        end
      end
      rules.end_offer(s, n);
    endfunction

    function void compare(longint c);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          bit u = vif.hint_urgent[s][r] === 1'b1;
          bit q = vif.hint_pullin[s][r] === 1'b1;
          bit f = vif.hint_rfm[s][r] === 1'b1;
          hint_checked++;
          if (u != m.urgent(s, r) || q != m.pullin_req(s, r) || f != m.rfm_req(s, r))
            err(c, $sformatf("hints sub%0d r%0d: seen urgent=%b pullin=%b rfm=%b, model %b/%b/%b (debt %0d timer %0d age %0d lockout %0d)",
                             s, r, u, q, f, m.urgent(s, r), m.pullin_req(s, r), m.rfm_req(s, r),
                             m.debt[s][r], m.timer[s][r], m.age[s][r], m.lockout[s][r]));
          if (u && !prev_urgent[s][r]) begin
            n_urgent_rise++;
            if (last_rise[s][r] >= 0) spacing[r / RANKS_PER_DIMM].push_back(int'(c - last_rise[s][r]));
            last_rise[s][r] = c;
          end
          if (q && !prev_pullin[s][r]) n_pullin_rise++;
          prev_urgent[s][r] = u;
          prev_pullin[s][r] = q;
        end
      end
    endfunction

    function void report(string name);
      $display("MEASURED %s hint_cycles_checked=%0d first_cycle_checks=%0d stalls=%0d column_stalls=%0d column_stalls_in_pullin=%0d raa_leave_outs=%0d",
               name, hint_checked / (NUM_SUBCH * NUM_RANKS), first_cycle_checked, n_stall, n_stall_col,
               n_stall_in_pullin, n_raa_left);
      $display("MEASURED %s refresh_passes=%0d in_pullin=%0d rfm_passes=%0d urgent_rises=%0d pullin_rises=%0d column_passes_exempt=%0d ticks=%0d pullin_timeouts=%0d",
               name, n_ref_pass, n_ref_in_pullin, n_rfm_pass, n_urgent_rise, n_pullin_rise, n_col_exempt_pass,
               m.ticks, m.timeouts);
      $display("MEASURED %s exempt_offered=%0d exempt_left_out_explained=%0d dram_max_debt=%0d dram_min_debt=%0d dram_max_raa=%0d",
               name, env.dram.exempt_offered, env.dram.exempt_explained, env.dram.max_debt, env.dram.min_debt,
               env.dram.max_raa);
    endfunction
  endclass

  // BASE OF THE REFRESH TESTS
  class tq_ref_test extends tq_top_test;
    tq_ref_monitor mon;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    // The monitor starts with a reset of the block, so it sees every offer after a release
    task start();
      tq_sched::hint_vif = vif;
      if (env.pvif == null) env.pvif = pwr_vif;
      mon = new(env, vif);
      fork
        mon.run();
      join_none
      reset_block(4);
    endtask

    // Read and write caps alike on both subchannels
    static function void col_caps(tq_active_cfg c, int rate, int depth);
      foreach (c.rd_rate[s]) begin
        c.rd_rate[s] = rate;
        c.rd_depth[s] = depth;
        c.wr_rate[s] = rate;
        c.wr_depth[s] = depth;
      end
    endfunction

    // Shadow writes, then a commit found by the environment through COMMIT_DONE
    task commit_cfg(tq_active_cfg next);
      reg_write(REG_INT_ENABLE, 32'h1 << INT_COMMIT_DONE);
      reg_write(REG_INT_STATUS, 32'h3FF);
      env.expect_commit(next);
      mon.set_cfg(next);
      reg_commit();
      env.wait_cycles(4);
      reg_write(REG_INT_STATUS, 32'h3FF);
      foreach (env.sched[s]) begin
        env.sched[s].guard.raaimt = next.raaimt;
        env.sched[s].guard.raammt = next.raammt;
        env.sched[s].guard.ref_dec = next.ref_dec;
      end
    endtask

    function tq_active_cfg reset_cfg();
      tq_active_cfg c = new();
      return c;
    endfunction

    // The bandwidth cap alone, every read and write cap at rate with a depth of 2
    function tq_active_cfg bw_cap_cfg(int rate, int pullin_timeout);
      tq_active_cfg c = reset_cfg();
      c.mode = 1 << MODE_BWCAP;
      c.pullin_timeout = pullin_timeout;
      col_caps(c, rate, 2);
      return c;
    endfunction

    // Limits made active with no traffic
    task apply_limits(tq_active_cfg c);
      stop_traffic();
      write_limits(c);
      commit_cfg(c);
    endtask

    task write_limits(tq_active_cfg c);
      reg_write(REG_MODE, 32'(c.mode));
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) reg_write(REG_RANK_ACT_LIMIT0 + 12'(4 * (4 * s + r)), 32'(c.rank_limit[s][r]));
        reg_write(REG_SUBCH_ACT_LIMIT0 + 12'(4 * s), 32'(c.subch_limit[s]));
        reg_write(REG_RD_CAP0 + 12'(4 * s), {6'h0, 10'(c.rd_depth[s]), 6'h0, 10'(c.rd_rate[s])});
        reg_write(REG_WR_CAP0 + 12'(4 * s), {6'h0, 10'(c.wr_depth[s]), 6'h0, 10'(c.wr_rate[s])});
      end
      reg_write(REG_CHAN_ACT_LIMIT, 32'(c.chan_limit));
      reg_write(REG_MIN_SHARE, 32'(c.min_share));
      reg_write(REG_EMER_ACT_LIMIT, 32'(c.emer_act));
      reg_write(REG_EMER_COL_RATE, {6'h0, 10'(c.emer_wr_rate), 6'h0, 10'(c.emer_rd_rate)});
      reg_write(REG_REF_CFG0, {8'h0, 4'(c.pullin), 4'(c.postpone), 16'(c.trefi)});
      reg_write(REG_REF_CFG1, 32'(c.pullin_timeout));
      reg_write(REG_RAA_CFG0, {7'h0, 9'(c.raammt), 7'h0, 9'(c.raaimt)});
      reg_write(REG_RAA_CFG1, 32'(c.ref_dec));
    endtask

    function void report_monitor();
      mon.report(name);
      if (mon.errors > 0) fail($sformatf("%0d refresh monitor errors", mon.errors));
    endfunction

    function void close(string what);
      report_monitor();
      if (mon.hint_checked == 0) fail("no hint was checked");
      if (env.stop) fail($sformatf("%s: the run stopped early", what));
    endfunction
  endclass

  // REF_THROTTLE_MODES: refresh and precharge never withheld, postponement kept, in every mode
  class test_ref_throttle_modes extends tq_ref_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 4000;
      cfg.density = 4;
      cfg.p_full = 70;
      cfg.req_rate = 90;
      cfg.p_row_hit = 40;
      cfg.ref_lazy = seed % 2;
      cfg.p_refsb = 40;
    endfunction

    virtual task body();
      int order[3] = '{0, 1, 2};
      start();
      order.shuffle();
      foreach (order[k]) phase(order[k]);
      close("throttle modes");
    endtask

    task phase(int kind);
      tq_active_cfg c = reset_cfg();
      longint stalls = mon.n_stall;
      longint exempt = env.dram.exempt_offered;
      string label;
      case (kind)
        0: begin
          label = "static_budget";
          c.mode = 1 << MODE_BUDGET;
          foreach (c.rank_limit[s, r]) c.rank_limit[s][r] = 6;
          c.min_share = 1;
        end
        1: begin
          label = "bandwidth_cap";
          c.mode = 1 << MODE_BWCAP;
          col_caps(c, 8, 2);
        end
        default: begin
          label = "emergency";
          c.emer_act = 2;
          c.emer_rd_rate = 4;
          c.emer_wr_rate = 4;
        end
      endcase
      apply_limits(c);
      if (kind == 2) pwr_vif.emergency = 1'b1;
      env.run_traffic(cfg.traffic_cycles);
      if (kind == 2) pwr_vif.emergency = 1'b0;
      env.wait_cycles(8);
      $display("MEASURED %s phase=%s throttle_stalls=%0d exempt_offered=%0d", name, label, mon.n_stall - stalls,
               env.dram.exempt_offered - exempt);
      if (mon.n_stall == stalls) fail($sformatf("phase %s: no throttle leave-out, the throttle did not bind", label));
      if (env.dram.exempt_offered == exempt) fail($sformatf("phase %s: no exempt command was offered", label));
    endtask
  endclass

  // REF_PULLIN: a stalled rank that owes refresh asks for it, and the scheduler moves it into the
  // stall; then the scheduler ignores the request and it times out
  class test_ref_pullin extends tq_ref_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 5000;
      cfg.density = 3;
      cfg.req_rate = 90;
      cfg.p_write = 30;
      cfg.p_row_hit = 85;
      cfg.ref_lazy = 1;
      cfg.p_sr = 0;
      cfg.p_pd = 0;
    endfunction

    virtual task body();
      longint moved, rises, timeouts;
      start();
      apply_limits(bw_cap_cfg(16, seed % 2 ? 64 : 256));

      env.run_traffic(cfg.traffic_cycles);
      moved = mon.n_ref_in_pullin;
      rises = mon.n_pullin_rise;
      $display("MEASURED %s followed: pullin_rises=%0d refreshes_moved_into_stalls=%0d pullin_refreshes_planned=%0d",
               name, rises, moved, env.sched[0].n_pullin_ref + env.sched[1].n_pullin_ref);
      if (rises == 0) fail("the pull-in request was never raised");
      if (moved == 0) fail("no refresh passed on a pull-in request");

      foreach (env.sched[s]) env.sched[s].follow_pullin = 1'b0;
      timeouts = mon.m.timeouts;
      env.run_traffic(cfg.traffic_cycles);
      $display("MEASURED %s ignored: pullin_rises=%0d timeouts=%0d", name, mon.n_pullin_rise - rises,
               mon.m.timeouts - timeouts);
      if (mon.m.timeouts == timeouts) fail("no pull-in request timed out while the scheduler ignored it");
      close("pull-in");
    endtask
  endclass

  // REF_URGENT_EXEMPT: an urgent rank's reads and writes pass a tight column cap, so a precharge
  // that its refresh needs, held behind a throttled read, waits at most one replay once the rank
  // is urgent. The pull-in request is kept short, so most refreshes wait for urgency.
  class test_ref_urgent_exempt extends tq_ref_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 6000;
      cfg.density = 2;
      cfg.req_rate = 90;
      cfg.p_write = 40;
      cfg.p_row_hit = 90;
      cfg.p_ap = 0;
      cfg.ref_lazy = 1;
      cfg.p_preab = 0;
      cfg.p_refsb = 0;
      cfg.p_sr = 0;
      cfg.p_pd = 0;
    endfunction

    virtual task body();
      start();
      apply_limits(bw_cap_cfg(4, 1));
      env.run_traffic(cfg.traffic_cycles);
      $display("MEASURED %s column_stalls=%0d column_passes_while_urgent=%0d precharges_while_urgent=%0d behind_a_throttled_column=%0d max_offers_while_urgent=%0d",
               name, mon.n_stall_col, mon.n_col_exempt_pass, mon.n_pre_urgent, mon.n_pre_behind_col,
               mon.max_pre_offers);
      if (mon.n_stall_col == 0) fail("the column cap never withheld a read or write");
      if (mon.n_col_exempt_pass == 0) fail("no read or write passed while its rank was urgent");
      if (mon.n_pre_urgent == 0) fail("no precharge passed while its rank was urgent");
      if (mon.n_pre_behind_col == 0) fail("no precharge of an urgent rank waited behind a throttled read or write");
      if (mon.max_pre_offers > 2)
        fail($sformatf("a precharge of an urgent rank was offered %0d times while the rank was urgent, more than one replay",
                       mon.max_pre_offers));
      close("urgent exemption");
    endtask
  endclass

  // REF_RAA: activates blocked at RAAMMT after reset and in traffic, refresh and refresh management
  // going first
  class test_ref_raa extends tq_ref_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 4000;
      cfg.density = 4;
      cfg.p_full = 70;
      cfg.req_rate = 90;
      cfg.p_row_hit = 5;
      cfg.p_ap = 60;
      cfg.rfm_after = 0;
      cfg.p_refsb = 50;
      cfg.p_rfmsb = 50;
      cfg.p_sr = 0;
    endfunction

    virtual task body();
      tq_active_cfg c;
      longint left, rule5, acts;
      // activates are offered first and refreshed around only later, by same-bank refreshes
      // that leave the other bank addresses blocked
      foreach (env.sched[s]) begin
        env.sched[s].raa_aware = 1'b0;
        env.sched[s].guard_refsb = 100;
        env.sched[s].guard_delay = 60;
      end
      start();

      // after reset
      env.run_traffic(cfg.traffic_cycles);
      left = mon.n_raa_left;
      rule5 = env.sched[0].n_rule5 + env.sched[1].n_rule5;
      acts = env.dram.count[0][CLS_ACT] + env.dram.count[1][CLS_ACT];
      $display("MEASURED %s after_reset: raa_leave_outs=%0d rule5_returns=%0d activates=%0d", name, left, rule5, acts);
      if (left == 0) fail("no activate was blocked at RAAMMT after reset");
      if (rule5 == 0) fail("no blocked activate was put behind a refresh");
      if (acts < 100) fail($sformatf("only %0d activates passed after reset", acts));

      // in traffic, with low thresholds
      foreach (env.sched[s]) env.sched[s].guard_delay = 0;
      c = reset_cfg();
      c.raaimt = 2;
      c.raammt = 2 + seed % 2;
      c.ref_dec = 1;
      cfg.rank_mask = (1 << RANKS_PER_DIMM) - 1;
      foreach (env.sched[s]) env.sched[s].guard_rfmsb = 70;
      apply_limits(c);
      env.dram.raaimt = c.raaimt;
      env.dram.raammt = c.raammt;
      env.dram.ref_dec = c.ref_dec;
      env.run_traffic(cfg.traffic_cycles);
      $display("MEASURED %s in_traffic: raa_leave_outs=%0d rfm_passes=%0d", name, mon.n_raa_left - left, mon.n_rfm_pass);
      if (mon.n_raa_left == left) fail("no activate was blocked at RAAMMT in traffic");
      if (mon.n_rfm_pass == 0) fail("no refresh management passed");
      close("RAA");
    endtask
  endclass

  // REF_WATCHDOG: no hang in normal traffic, and the cycle watchdog catches a scheduler that
  // ignores urgent refresh after a reset
  class test_ref_watchdog extends tq_ref_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 3000;
      cfg.req_rate = 80;
      cfg.p_sr = 0;
      cfg.p_pd = 0;
    endfunction

    virtual task body();
      int errors_before;
      longint left, start_cycle;
      start();
      env.run_traffic(cfg.traffic_cycles);
      if (env.stop) fail("the watchdog fired in normal traffic");
      close("normal traffic");

      // broken scheduler: blocked activates stay in front and nothing refreshes
      errors_before = env.errors;
      left = mon.n_raa_left;
      cfg.watchdog = 500;
      foreach (env.sched[s]) begin
        env.sched[s].ignore_guard = 1'b1;
        env.sched[s].raa_aware = 1'b0;
        env.sched[s].enabled = 1'b1;
        env.sched[s].traffic_on = 1'b1;
      end
      reset_block(4);
      env.last_accept = env.cycle;
      start_cycle = env.cycle;
      while (!env.stop && env.cycle < start_cycle + 4000) env.wait_cycles(1);
      $display("MEASURED %s broken scheduler: watchdog_fired=%0d after=%0d cycles raa_leave_outs=%0d", name,
               env.stop, env.cycle - start_cycle, mon.n_raa_left - left);
      if (!env.stop) fail("the watchdog did not fire on a scheduler that ignores urgent refresh");
      else if (env.errors != errors_before + 1) fail($sformatf("expected only the watchdog error, found %0d", env.errors - errors_before));
      else env.errors--;
      if (mon.n_raa_left == left) fail("the broken scheduler was never blocked at RAAMMT");
      foreach (env.sched[s]) env.sched[s].traffic_on = 1'b0;
      env.wait_cycles(LATENCY + 2);
      report_monitor();
    endtask
  endclass

  // REF_TEMPERATURE: tREFI halves for a DIMM whose source is lost or above TEMP_HIGH
  class test_ref_temperature extends tq_ref_test;
    int raw[NUM_DIMMS];
    bit lost[NUM_DIMMS];
    int good[NUM_DIMMS], bad[NUM_DIMMS];
    int temp_high = 'h550;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 3000;
      cfg.req_rate = 60;
      cfg.ref_lazy = 1;
      cfg.p_ref_early = 0;
      cfg.p_sr = 0;
      cfg.p_pd = 0;
    endfunction

    // One sample, strobed in the cycle of the step just taken; the guard sees it two cycles later
    task sample(int d, int value, bit ok);
      longint c = env.cycle;
      strobe_temp(d, value, ok ? 0 : 1);
      if (ok) begin
        bad[d] = 0;
        good[d]++;
        raw[d] = value;
        if (good[d] >= 8) lost[d] = 1'b0;
      end else begin
        good[d] = 0;
        bad[d]++;
        if (bad[d] >= 4) lost[d] = 1'b1;
      end
      mon.hot_from(c + 1, d, lost[d] || raw[d] > temp_high);
      hot_to_reference(d, lost[d] || raw[d] > temp_high);
    endtask

    // The reference model has no telemetry input, so its guard is told of the change one step
    // ahead of the cycle in which the guard takes it
    task hot_to_reference(int d, bit value);
      fork
        begin
          env.wait_cycles(1);
          env.model.refg.hot[d] = value;
        end
      join_none
    endtask

    // Samples of both DIMMs every 16 cycles, ramping towards the targets, for a number of cycles
    task drive(int target[NUM_DIMMS], bit ok[NUM_DIMMS], longint cycles);
      longint end_at = env.cycle + cycles;
      int now[NUM_DIMMS];
      now = raw;
      while (env.cycle < end_at && !env.stop) begin
        for (int d = 0; d < NUM_DIMMS; d++) begin
          if (now[d] < target[d]) now[d] += 16;
          else if (now[d] > target[d]) now[d] -= 16;
          if (now[d] > target[d] - 16 && now[d] < target[d] + 16) now[d] = target[d] + $urandom_range(2);
          tq_dram_model::dimm_hot[d] = now[d] > temp_high;
          sample(d, now[d], ok[d]);
          env.wait_cycles(7);
        end
      end
    endtask

    task phase(string label, int target[NUM_DIMMS], bit ok[NUM_DIMMS], int expect_interval[NUM_DIMMS]);
      mon.clear_spacing();
      fork
        drive(target, ok, cfg.traffic_cycles);
        env.run_traffic(cfg.traffic_cycles);
      join
      for (int d = 0; d < NUM_DIMMS; d++) check_spacing(label, d, expect_interval[d]);
    endtask

    // Spacing of urgent rises: a multiple of the interval, and the interval itself at least once
    function void check_spacing(string label, int d, int interval);
      int exact = 0, bad_spacing = 0, smallest = 1 << 30;
      foreach (mon.spacing[d][k]) begin
        int v = mon.spacing[d][k];
        if (v < smallest) smallest = v;
        if (v == interval) exact++;
        if (v % interval != 0) bad_spacing++;
      end
      $display("MEASURED %s phase=%s dimm=%0d expected_interval=%0d smallest_urgent_spacing=%0d spacings=%0d at_interval=%0d",
               name, label, d, interval, smallest, mon.spacing[d].size(), exact);
      if (exact == 0) fail($sformatf("phase %s DIMM %0d: no urgent spacing of %0d cycles", label, d, interval));
    endfunction

    virtual task body();
      int target[NUM_DIMMS];
      bit ok[NUM_DIMMS];
      int interval[NUM_DIMMS];
      start();
      foreach (lost[d]) begin
        lost[d] = 1'b1;
        raw[d] = 'h3C0;
        good[d] = 0;
        bad[d] = 0;
      end

      // no sample since reset: lost and hot; the DIMMs are hot, so the DRAM needs the short interval
      tq_dram_model::dimm_hot = '{1'b1, 1'b1};
      interval = '{624, 624};
      mon.clear_spacing();
      env.run_traffic(cfg.traffic_cycles);
      for (int d = 0; d < NUM_DIMMS; d++) check_spacing("never_seen", d, interval[d]);

      // DIMM 0 cool and seen, DIMM 1 above TEMP_HIGH
      target = '{'h3C0, 'h580};
      ok = '{1'b1, 1'b1};
      raw = '{'h3C0, 'h580};
      interval = '{1248, 624};
      phase("cool_and_hot", target, ok, interval);

      // DIMM 0 heats past TEMP_HIGH, DIMM 1 cools below it
      target = '{'h580, 'h4C0};
      interval = '{624, 1248};
      phase("crossing", target, ok, interval);

      // DIMM 0 falls to 83 C, then its source goes bad while it heats again
      target = '{'h530, 'h4C0};
      interval = '{1248, 1248};
      phase("cooling", target, ok, interval);
      ok = '{1'b0, 1'b1};
      tq_dram_model::dimm_hot[0] = 1'b1;
      target = '{'h580, 'h4C0};
      interval = '{624, 1248};
      phase("source_lost", target, ok, interval);
      close("temperature");
    endtask
  endclass

  // REF_RESET: resets of the block alone in mid-traffic with refresh owed, and an access in the
  // first cycle after each one
  class test_ref_reset extends tq_ref_test;
    int resets = 6;
    int owed_at_reset;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 9000;
      cfg.density = 4;
      cfg.p_full = 80;
      cfg.p_idle = 0;
      cfg.p_sr = 0;
    endfunction

    virtual task body();
      longint refs;
      start();
      refs = mon.n_ref_pass;
      fork
        env.run_traffic(cfg.traffic_cycles);
        inject();
      join
      $display("MEASURED %s resets=%0d offers_in_first_cycle=%0d owed_at_reset=%0d first_cycle_checks=%0d refreshes_scheduled_by_urgent=%0d",
               name, env.resets, env.n_release_offers, owed_at_reset, mon.first_cycle_checked,
               env.sched[0].n_urgent_ref + env.sched[1].n_urgent_ref);
      if (mon.first_cycle_checked < resets + 1) fail("too few first cycles after reset were checked");
      if (owed_at_reset == 0) fail("no reset began with refresh owed");
      close("reset");
    endtask

    task inject();
      env.wait_cycles(400);
      for (int i = 0; i < resets && !env.stop; i++) begin
        int len = i == 0 ? 1 : $urandom_range(40, 1);
        for (int s = 0; s < NUM_SUBCH; s++)
          for (int r = 0; r < NUM_RANKS; r++) if (mon.m.debt[s][r] >= 1) owed_at_reset++;
        reset_for(len);
        read_at_release(REG_REF_CFG0 + ACTIVE_OFFSET, 32'h0044_04E0, "active REF_CFG0");
        env.wait_cycles($urandom_range(1100, 700));
      end
    endtask
  endclass

  // REF_BOUND_*: saturating traffic under the bandwidth cap or the static activate budget at the
  // reset PULLIN_TIMEOUT, with no temperature source (tREFI halved) or with both DIMMs reporting
  // above TEMP_HIGH. Every pass on the PHY lanes is counted against the bounds of the caps, with
  // the urgent, forced and minimum-share passes counted apart.
  class test_ref_bound extends tq_ref_test;
    bit budget;
    bit hot;
    int bucket_len = 32;
    longint measure_cycles = 24000;
    int starve_bound;
    longint samples;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed, bit budget,
                 bit hot);
      super.new(name, vif, avif, seed);
      this.budget = budget;
      this.hot = hot;
      // The column bound is 512 cycles at four ranks and scales with them, because a read or write
      // waits for the commands of the other ranks of its subchannel. With two ranks at 512 cycles,
      // reads and writes were seldom or never forced.
      starve_bound = budget ? 1024 : 128 * NUM_RANKS;
    endfunction

    virtual function void configure();
      saturating_traffic(budget ? 5 : 90, budget ? 80 : 5, 40);
      cfg.traffic_cycles = measure_cycles;
      cfg.budget_cycles = 200000;
      cfg.ref_lazy = 1;
    endfunction

    // Samples of both DIMMs every 8 cycles, 88 C and a little above. No two in a row are equal, so
    // none is stuck, and the first is taken as it is because there is no reference yet.
    task drive_hot();
      forever begin
        for (int d = 0; d < NUM_DIMMS; d++) begin
          strobe_temp(d, 'h580 + int'(samples % 8), 0);
          env.wait_cycles(3);
        end
        samples++;
      end
    endtask

    virtual task body();
      tq_active_cfg c;
      string label = {budget ? "act_budget" : "bw_cap", hot ? "_hot" : "_no_source"};
      bit [31:0] forced_before, forced_after, status;
      longint model_forced, first, last, first_bucket, last_bucket, urgent_passes = 0, forced_columns = 0;
      int rank_limit[NUM_SUBCH][NUM_RANKS], subch_limit[NUM_SUBCH];
      int rate[NUM_SUBCH][2], depth[NUM_SUBCH][2];
      start();
      if (hot) begin
        fork
          drive_hot();
        join_none
      end

      // limits under test
      c = reset_cfg();
      if (budget) begin
        c.mode = 1 << MODE_BUDGET;
        foreach (c.rank_limit[s, r]) c.rank_limit[s][r] = $urandom_range(14, 8);
        foreach (c.subch_limit[s]) c.subch_limit[s] = $urandom_range(40, 32);
        c.chan_limit = $urandom_range(70, 60);
        c.min_share = 3;
      end else begin
        c.mode = 1 << MODE_BWCAP;
        foreach (c.rd_rate[s]) begin
          c.rd_rate[s] = $urandom_range(32, 16);
          c.rd_depth[s] = $urandom_range(8, 2);
          c.wr_rate[s] = $urandom_range(24, 12);
          c.wr_depth[s] = $urandom_range(8, 2);
        end
      end
      stop_traffic();
      reg_write(REG_WINDOW, bucket_len);
      reg_write(REG_EST_PERIOD, 20'hFFFFF);
      reg_write(REG_STARVE_BOUND, starve_bound);
      write_limits(c);
      commit_cfg(c);
      env.starve_bound = starve_bound;

      // the bounds take the active set as the sanitizer left it
      c = env.model.cfg;
      rank_limit = c.rank_limit;
      subch_limit = c.subch_limit;
      foreach (rate[s]) begin
        rate[s] = '{c.rd_rate[s], c.wr_rate[s]};
        depth[s] = '{c.rd_depth[s], c.wr_depth[s]};
      end
      $display("INFO %s %s mode=%0d window=%0d starve_bound=%0d pullin_timeout=%0d min_share=%0d chan_limit=%0d",
               name, label, c.mode, 16 * c.bucket_len, c.starve_bound, c.pullin_timeout, c.min_share, c.chan_limit);

      // traffic, with the forced passes counted by the block and by the model
      reg_read(REG_FORCED_PASSES, forced_before);
      model_forced = env.model.phy_forced;
      env.model.clear_columns();
      first = env.cycle;
      first_bucket = env.model.bucket_of(env.commit_cycle + 1) + NUM_BUCKETS - 1;
      fork
        env.run_traffic(measure_cycles);
        begin
          env.wait_cycles(4000);
          reg_read(REG_STATUS, status);
        end
      join
      last = env.cycle - LATENCY - 2;
      last_bucket = env.model.tb.bucket - 1;
      reg_read(REG_FORCED_PASSES, forced_after);
      model_forced = env.model.phy_forced - model_forced;

      // the bounds, term by term
      $display("MEASURED %s %s cycles=%0d forced_passes_block=%0d forced_passes_model=%0d temperature_samples=%0d status_temp_lost=%0d",
               name, label, last - first + 1, forced_after - forced_before, model_forced, samples, status[5:4]);
      if (budget) begin
        int most_share, most_forced;
        void'(window_bound(label, rank_limit, subch_limit, c.chan_limit, c.min_share, first_bucket, last_bucket,
                           most_share, most_forced));
        if (env.model.n_throttle[0][0] + env.model.n_throttle[1][0] == 0) fail("no activate was throttled");
        if (most_share == 0) fail("no window held a minimum-share activate, the M term was not exercised");
        if (model_forced == 0) fail("no activate was forced, the F term was not exercised");
      end else begin
        for (int s = 0; s < NUM_SUBCH; s++) begin
          for (int k = 0; k < 2; k++) begin
            real unexplained, per_cycle;
            void'(credit_bound(label, s, k, rate[s][k], depth[s][k], first, last, unexplained, per_cycle));
            if (env.model.n_throttle[s][k+1] == 0) fail($sformatf("%s sub %0d: the cap of kind %0d never bound", label, s, k));
            for (longint t = first; t <= last; t++) begin
              urgent_passes += env.model.col_urgent_at(s, k, t);
              forced_columns += env.model.col_forced_at(s, k, t);
            end
          end
        end
        $display("MEASURED %s %s column_passes_urgent=%0d column_passes_forced=%0d", name, label, urgent_passes,
                 forced_columns);
        if (urgent_passes == 0) fail("no read or write passed while its rank was urgent, the U term was not exercised");
        if (forced_columns == 0) fail("no read or write was forced, the F term was not exercised");
      end
      if (32'(forced_after - forced_before) != 32'(model_forced))
        fail($sformatf("FORCED_PASSES rose by %0d, the model forced %0d passes on the PHY lanes", forced_after - forced_before,
                       model_forced));
      if (hot && status[5:4] != 2'b00) fail($sformatf("STATUS.TEMP_LOST reads %b with temperatures driven", status[5:4]));
      if (!hot && status[5:4] != 2'b11) fail($sformatf("STATUS.TEMP_LOST reads %b with no temperature source", status[5:4]));
      close(label);
    endtask
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_ref_throttle_modes t1;
    test_ref_pullin t2;
    test_ref_urgent_exempt t3;
    test_ref_raa t4;
    test_ref_watchdog t5;
    test_ref_temperature t6;
    test_ref_reset t7;
    test_ref_bound t8;
    case (name)
      "ref_throttle_modes": begin t1 = new(name, vif, avif, seed); return t1; end
      "ref_pullin": begin t2 = new(name, vif, avif, seed); return t2; end
      "ref_urgent_exempt": begin t3 = new(name, vif, avif, seed); return t3; end
      "ref_raa": begin t4 = new(name, vif, avif, seed); return t4; end
      "ref_watchdog": begin t5 = new(name, vif, avif, seed); return t5; end
      "ref_temperature": begin t6 = new(name, vif, avif, seed); return t6; end
      "ref_reset": begin t7 = new(name, vif, avif, seed); return t7; end
      "ref_bound_bw": begin t8 = new(name, vif, avif, seed, 1'b0, 1'b0); return t8; end
      "ref_bound_bw_hot": begin t8 = new(name, vif, avif, seed, 1'b0, 1'b1); return t8; end
      "ref_bound_act": begin t8 = new(name, vif, avif, seed, 1'b1, 1'b0); return t8; end
      "ref_bound_act_hot": begin t8 = new(name, vif, avif, seed, 1'b1, 1'b1); return t8; end
      default: return null;
    endcase
  endfunction
endpackage
