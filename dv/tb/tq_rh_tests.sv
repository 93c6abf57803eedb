// Top-level tests of row-hammer steering.
package tq_rh_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;
  import tq_tenant_directed_pkg::*;

  // ACTIVATES BY HOT BANK AND OUTCOME
  // Taken from the reference model's prediction of every decision, which the scoreboard holds to
  // the responses cycle for cycle
  class tq_rh_tally;
    longint hot_pass, hot_plain, hot_share, hot_forced, hot_steered, cold_pass, cold_left;
    longint steer_alone, steer_with_others;
    longint delayed_other;  // a command free of every throttle, left out, and not a steered hot activate
    longint forced_at[NUM_SUBCH][NUM_RANKS][NUM_BANKS];  // forced activates by bank

    function new();
      foreach (forced_at[s, r, b]) forced_at[s][r][b] = 0;
    endfunction
  endclass

  // BASE TEST
  class tq_rh_test extends tq_tenant_directed_test;
    tq_rh_tally tally = new();
    tq_rh_cov rh_cov;
    int raaimt = 32, raammt = 96, ref_dec = 32;
    int rh_hot = 64, rh_gap = 64, rh_burst = 4;
    longint watch_from;
    int max_report = 10;
    int reports;

    // hint_rh_hot_o around each reset after start_rh, from the samples with the cycle's rst_n
    longint mask_reset_cycles, mask_first_cycles, mask_wrong;
    int cold_before_reset = -1;  // cold banks in the last cycle before the latest reset

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
      bucket_len = 64;
    endfunction

    virtual function void configure();
      super.configure();
      cfg.rfm_after = 0;
      cfg.p_sr = 0;
      cfg.p_pd = 0;
    endfunction

    function void note(string msg);
      reports++;
      if (reports <= max_report) $display("INFO %s %s", name, msg);
    endfunction

    // Hints at the ports, coverage from the model, and the decisions tallied
    task start_rh();
      tq_sched::hint_vif = vif;
      rh_cov = new();
      env.model.rh_cov = rh_cov;
      fork
        forever begin
          @(env.tick);
          tally_decision(env.last_pred, env.last_offer, env.last_out);
        end
        watch_reset_mask();
      join_none
    endtask

    // HOT MASK AROUND A RESET
    // Read from the port alone: 0 in every reset cycle, and every bank hot in the first three
    // cycles after it. Nothing passes before offer 4, so no refresh can lower a count of RAAMMT
    // that early. The sample of cycle c is taken after the tick of c, so it is read two ticks on.
    task watch_reset_mask();
      int since = 4;
      forever begin
        longint c;
        logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] seen;
        @(env.tick);
        c = env.cycle - 2;
        if (!env.model.seen_hot.exists(c)) continue;
        seen = env.model.seen_hot[c];

        // reset cycles
        if (env.low.exists(c)) begin
          if (since > 0 && env.model.seen_hot.exists(c - 1)) begin
            cold_before_reset = 0;
            for (int s = 0; s < NUM_SUBCH; s++)
              for (int r = 0; r < NUM_RANKS; r++)
                for (int b = 0; b < NUM_BANKS; b++) cold_before_reset += env.model.seen_hot[c - 1][s][r][b] === 1'b0;
          end
          since = 0;
          mask_reset_cycles++;
          mask_compare(c, "in reset", seen, 1'b0);
          continue;
        end

        // first cycles after reset
        if (since < 4) since++;
        if (since > 3) continue;
        mask_first_cycles++;
        mask_compare(c, $sformatf("cycle %0d after reset", since), seen, 1'b1);
      end
    endtask

    function void mask_compare(longint c, string when, logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] seen,
                               bit hot);
      logic [NUM_BANKS-1:0] want = {NUM_BANKS{hot}};
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (seen[s][r] === want) continue;
          mask_wrong++;
          if (mask_wrong <= max_report)
            fail($sformatf("cycle %0d, %s: hint_rh_hot_o of rank %0d.%0d reads %h, expected %h", c, when, s, r,
                           seen[s][r], want));
        end
      end
    endfunction

    function void tally_decision(tq_pred p, tq_offer o, tq_outputs out);
      if (p == null || o == null || !p.seen() || o.cycle < watch_from) return;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int j = 0; j < NUM_CAND; j++) begin
          cmd_class_e cls;
          bit acc = out.accept[s][j] === 1'b1;
          int r, b;
          if (!o.valid[s][j]) continue;
          cls = tq_decode(o.ca0[s][j]);
          r = int'(o.cs[s][j]);
          b = int'(o.ca0[s][j][CA_BA_LSB+:BA_W+BG_W]);
          if (p.free_pass[s][j] && !acc && !(cls == CLS_ACT && p.hot[s][j] && (p.cause[s][j] & CAUSE_STEER) != 0)) begin
            tally.delayed_other++;
            note($sformatf("offer %0d sub %0d cand %0d %s rank %0d bank %0d left out with no throttle but steering on a hot bank (%s, causes %s)",
                           o.cycle, s, j, cls.name(), r, b, tq_out_name(p.outcome[s][j]), tq_cause_name(p.cause[s][j])));
          end
          if (cls != CLS_ACT) continue;
          if (p.outcome[s][j] == OUT_PASS_FORCED) tally.forced_at[s][r][b]++;
          if (p.outcome[s][j] == OUT_THROTTLE && (p.cause[s][j] & CAUSE_STEER) != 0) begin
            if (p.cause[s][j] == CAUSE_STEER) tally.steer_alone++;
            else tally.steer_with_others++;
          end
          if (!p.hot[s][j]) begin
            if (acc) tally.cold_pass++;
            else if (p.outcome[s][j] == OUT_THROTTLE && (p.cause[s][j] & CAUSE_STEER) != 0) tally.cold_left++;
            continue;
          end
          if (acc) begin
            tally.hot_pass++;
            if (p.outcome[s][j] == OUT_PASS_FORCED) tally.hot_forced++;
            else if (p.share[s][j]) tally.hot_share++;
            else tally.hot_plain++;
          end else if (p.outcome[s][j] == OUT_THROTTLE && (p.cause[s][j] & CAUSE_STEER) != 0) begin
            tally.hot_steered++;
          end
        end
      end
    endfunction

    // REGISTERS
    task write_rh(int hot, int gap, int burst);
      rh_hot = hot;
      rh_gap = gap;
      rh_burst = burst;
      reg_write(REG_RH_HOT, hot);
      reg_write(REG_RH_GAP, gap);
      reg_write(REG_RH_BURST, burst);
    endtask

    task write_raa(int imt, int mmt, int dec);
      raaimt = imt;
      raammt = mmt;
      ref_dec = dec;
      reg_write(REG_RAA_CFG0, {7'h0, 9'(mmt), 7'h0, 9'(imt)});
      reg_write(REG_RAA_CFG1, 32'(dec));
    endtask

    // The DRAM's own thresholds follow the block's active ones
    function void raa_to_dram();
      env.dram.set_raa(env.model.cfg.raaimt, env.model.cfg.raammt, env.model.cfg.ref_dec);
    endfunction

    task commit_mode(int mode);
      reg_write(REG_MODE, mode);
      reg_commit();
      raa_to_dram();
    endtask

    function void hammer(int s, int r, int banks[$], int depth = 2);
      env.sched[s].hammer_on = 1'b1;
      env.sched[s].hammer_rank = r;
      env.sched[s].hammer_bank = banks;
      env.sched[s].hammer_depth = depth;
    endfunction

    function void hammer_off(int s);
      env.sched[s].hammer_on = 1'b0;
    endfunction

    function void rfm_delay(int cycles);
      foreach (env.sched[s]) env.sched[s].rfm_delay = cycles;
    endfunction

    // Traffic of one subchannel to the given ranks only (0 for the hammer alone)
    function void ranks_of(int s, int mask);
      tq_cmd_cfg c = new env.sched[s].cfg;
      c.rank_mask = mask;
      if (mask == 0) begin
        c.req_rate = 0;
        c.rank_mask = 1;
      end
      env.sched[s].cfg = c;
    endfunction

    // THE BOUND ON HOT PASSES
    // Every rank over the decision cycles first..last; returns the largest count seen in an
    // interval that met its bound exactly or came closest
    function void check_bound(string label, longint first, longint last, output longint intervals, output int passes);
      int worst_all = -(1 << 30);
      intervals = 0;
      passes = 0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          longint from, to, n_int;
          int count, worst;
          worst = env.model.rh.worst_interval(s, r, first, last, from, to, count, n_int);
          intervals += n_int;
          foreach (env.model.rh.pass_cycle[s][r][i])
            passes += env.model.rh.pass_cycle[s][r][i] >= first && env.model.rh.pass_cycle[s][r][i] <= last;
          if (n_int == 0) continue;
          if (worst > worst_all) worst_all = worst;
          $display("MEASURED %s seed=%0d %s rank=%0d.%0d intervals=%0d closest: %0d passes in cycles %0d..%0d, %0d over the bound",
                   name, seed, label, s, r, n_int, count, from, to, worst);
          if (worst > 0)
            fail($sformatf("%s rank %0d.%0d: %0d plain hot passes in cycles %0d..%0d, %0d beyond RH_BURST + ceil((t - 1) / G)",
                           label, s, r, count, from, to, worst));
        end
      end
    endfunction

    function void tally_summary(string label);
      $display("MEASURED %s seed=%0d %s hot_passes=%0d plain=%0d share=%0d forced=%0d steered=%0d steered_alone=%0d steered_with_others=%0d cold_passes=%0d cold_steered=%0d delayed_other=%0d dropped=%0d",
               name, seed, label, tally.hot_pass, tally.hot_plain, tally.hot_share, tally.hot_forced, tally.hot_steered,
               tally.steer_alone, tally.steer_with_others, tally.cold_pass, tally.cold_left, tally.delayed_other,
               env.model.rh.n_dropped);
      $display("MEASURED %s seed=%0d %s hot_mask_cycles=%0d hot_mask_errors=%0d checks_in_cycles_1_2_3_after_reset=%0d/%0d/%0d resets=%0d",
               name, seed, label, env.model.hot_cycles, env.model.hot_errors, env.model.hot_first_checked[0],
               env.model.hot_first_checked[1], env.model.hot_first_checked[2], env.resets);
      if (tally.cold_left != 0) fail($sformatf("%0d activates to cold banks were refused by steering", tally.cold_left));
      if (env.model.hot_errors != 0) fail($sformatf("the hot mask differs from the model in %0d checks", env.model.hot_errors));
      if (env.model.hot_first_checked[0] < env.resets)
        fail($sformatf("the hot mask was checked in the first cycle after %0d of %0d resets", env.model.hot_first_checked[0], env.resets));
    endfunction

    // Schedulers stopped and the path empty, so counters and readouts hold still for reads
    task quiet();
      foreach (env.sched[s]) env.sched[s].enabled = 1'b0;
      env.wait_cycles(LATENCY + 4);
    endtask

    task resume();
      foreach (env.sched[s]) env.sched[s].enabled = 1'b1;
      env.last_accept = env.cycle;
    endtask

    // STATISTICS
    task expect_reg(bit [11:0] addr, bit [31:0] want, string label);
      bit [31:0] data;
      reg_read(addr, data);
      if (data !== want) fail($sformatf("%s (0x%03h) reads %0d (0x%h), the model gives %0d (0x%h)", label, addr, data, data, want, want));
      else $display("INFO %s %s reads %0d as the model", name, label, data);
    endtask

    task check_counters();
      for (int s = 0; s < NUM_SUBCH; s++)
        for (int r = 0; r < NUM_RANKS; r++)
          expect_reg(REG_RH_WITHHELD0 + 12'(4 * (NUM_RANKS * s + r)), 32'(env.model.rh.n_steered[s][r]),
                     $sformatf("RH_WITHHELD%0d", NUM_RANKS * s + r));
      expect_reg(REG_RH_DROPPED, 32'(env.model.rh.n_dropped), "RH_DROPPED");
      for (int s = 0; s < NUM_SUBCH; s++)
        expect_reg(REG_RAA_LEFT_OUT0 + 12'(4 * s), 32'(env.model.rh.n_raa_left[s]), $sformatf("RAA_LEFT_OUT%0d", s));
    endtask

    task check_readouts();
      for (int s = 0; s < NUM_SUBCH; s++) begin
        bit [31:0] want = '0;
        for (int r = 0; r < NUM_RANKS; r++) want[8*r+:6] = 6'(env.model.refg.hot_count(s, r));
        expect_reg(REG_RH_HOT_BANKS0 + 12'(4 * s), want, $sformatf("RH_HOT_BANKS%0d", s));
      end
      expect_reg(REG_RH_FORCE, {env.model.rh.in_force, 6'h0, 9'(env.model.rh.hot_level), 16'(env.model.rh.gap)}, "RH_FORCE");
    endtask

    // Entries of the event log with the given code, as {argument, value}
    task log_entries(int code, output int args[$], output int values[$], output longint times[$]);
      bit [31:0] status, lo, hi;
      args.delete();
      values.delete();
      times.delete();
      reg_read(REG_LOG_STATUS, status);
      for (int i = 0; i < int'(status[6:0]); i++) begin
        reg_write(REG_LOG_INDEX, i);
        reg_read(REG_LOG_DATA_LO, lo);
        reg_read(REG_LOG_DATA_HI, hi);
        if (int'(hi[7:0]) != code) continue;
        args.push_back(int'(hi[15:8]));
        values.push_back(int'(hi[31:16]));
        times.push_back(longint'(lo));
      end
    endtask

    task empty_log();
      reg_write(REG_LOG_STATUS, 32'h1);
    endtask

    task set_bound(string label, longint first, output int passes);
      longint intervals;
      check_bound(label, first, env.cycle - 1, intervals, passes);
      if (intervals == 0)
        fail($sformatf("%s: no interval with a plain hot pass while steering was in force (%0d plain hot passes, %0d setting changes, in force %0d)",
                       label, passes, env.model.rh.set_cycle.size(), env.model.rh.in_force));
    endtask
  endclass

  // HAMMER WITH STEERING: two banks of rank 0 of subchannel 0 (and one of rank 2 of subchannel 1
  // on seeds 2 and 3) beside ordinary traffic. The plain hot passes of every rank stay within
  // RH_BURST + ceil((t - 1) / G) over every interval, no cold activate is refused, and no command
  // other than a hot activate refused by steering is delayed, since steering is the only throttle.
  // gate_top runs it on the netlist at the reduced sizes.
  class test_rh_bound extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int passes;
      longint intervals;
      int gaps[3] = '{48, 32, 96};
      int bursts[3] = '{2, 4, 6};
      base_setup(1024);
      write_raa(48, 96, 8);
      write_rh(24 + 8 * (seed % 3), gaps[seed % 3], bursts[seed % 3]);
      start_rh();
      commit_mode(1 << MODE_RH_STEER);
      rfm_delay(300 + 100 * (seed % 3));
      // a reduced build has two ranks of eight banks, so the hammered banks fold into them
      hammer(0, 0, '{5, 22 % NUM_BANKS});
      if (seed % 3 != 1) hammer(1, 2 % NUM_RANKS, '{9 % NUM_BANKS});
      // the scheduler's own activate timing looser than the block's, so TIMING leave-outs occur
      if (seed % 3 == 2) cfg.set_loose(32, 8, 13);
      env.start_traffic();
      run_for(1000);
      watch_from = env.cycle;
      run_for(11000);
      check_bound("hammer", watch_from, env.cycle - 1, intervals, passes);
      env.drain_traffic();
      tally_summary("hammer");
      $display("MEASURED %s seed=%0d hot_passes=%0d plain=%0d steered=%0d bound_intervals=%0d hot_mask_cycles=%0d hot_mask_errors=%0d",
               name, seed, tally.hot_pass, tally.hot_plain, tally.hot_steered, intervals, env.model.hot_cycles,
               env.model.hot_errors);
      if (intervals == 0) fail("no interval with a plain hot pass while steering was in force");
      if (tally.hot_steered == 0) fail("no hot activate was refused by steering");
      if (tally.hot_plain == 0) fail("no hot activate passed on a token");
      if (tally.delayed_other != 0) fail($sformatf("%0d commands delayed that steering may not delay", tally.delayed_other));
    endtask
  endclass

  // SETTINGS UNDER A HAMMER: steering entered, RH_HOT lowered, RH_GAP shortened and lengthened,
  // RH_HOT raised and the mode left, each committed under the hammer. The bound holds over every
  // interval with the gap in force as the ramp gives it, and each step of the ramp is seen.
  class test_rh_settings extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int passes, steps[5];
      base_setup(1024);
      write_raa(64, 96, 8);
      write_rh(40, 64, 3);
      start_rh();
      commit_mode(0);
      rfm_delay(500);
      hammer(0, 1, '{3, 12});
      hammer(1, 0, '{7});
      env.start_traffic();
      run_for(1500);
      watch_from = env.cycle;

      // entry, then a lower threshold
      commit_mode(1 << MODE_RH_STEER);
      run_for(2500);
      write_rh(24, 64, 3);
      reg_commit();
      run_for(2000);

      // a shorter gap halves toward it, a longer one applies at once
      write_rh(24, 8 + 8 * (seed % 2), 3);
      reg_commit();
      run_for(1500);
      write_rh(24, 128, 3);
      reg_commit();
      run_for(2000);

      // a higher threshold and leaving the mode ramp through the gap
      write_rh(56, 128, 3);
      reg_commit();
      run_for(2500);
      reg_write(REG_MODE, 0);
      reg_commit();
      run_for(2500);
      set_bound("settings", watch_from, passes);
      env.drain_traffic();
      tally_summary("settings");
      steps = '{0, 0, 0, 0, 0};
      foreach (env.model.rh.set_cycle[i]) if (env.model.rh.set_cycle[i] >= watch_from && i > 0) begin
        if (env.model.rh.set_force[i] && !env.model.rh.set_force[i-1]) steps[0]++;
        if (!env.model.rh.set_force[i] && env.model.rh.set_force[i-1]) steps[1]++;
        if (env.model.rh.set_gap[i] < env.model.rh.set_gap[i-1]) steps[2]++;
        if (env.model.rh.set_gap[i] > env.model.rh.set_gap[i-1]) steps[3]++;
      end
      $display("MEASURED %s seed=%0d entries=%0d releases=%0d gap_halvings=%0d gap_rises=%0d",
               name, seed, steps[0], steps[1], steps[2], steps[3]);
      if (steps[0] == 0 || steps[1] == 0 || steps[2] < 6 || steps[3] == 0) fail("the settings in force did not take every step");
      if (env.model.rh.in_force) fail("steering still in force after leaving the mode");
      if (tally.delayed_other != 0) fail($sformatf("%0d commands delayed that steering may not delay", tally.delayed_other));
    endtask
  endclass

  // EVERY THROTTLE TOGETHER: steering with the static budget, tenant budgets, the power cap (its
  // budget pinned where the credit never closes, so the run stays cycle exact) and an emergency.
  // Every throttle leave-out is put down to its causes, and steering refuses activates alone and
  // together with a budget. The leave-outs shared with the emergency are printed.
  class test_rh_combined extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int passes, with_cause[NUM_CAUSES];
      int c = 0;
      spread(4);
      foreach (tenant_limit[u]) tenant_limit[u] = 4 * 16 * 64;
      tenant_limit[0] = 40;
      tenant_limit[1] = 60;
      set_all_limits(64, 160, 256, 2);
      pin_budget('hFFFF);
      reg_write(REG_EMER_ACT_LIMIT, 12);
      write_raa(64, 96, 2);
      write_rh(12, 48, 2);
      bucket_len = 64;
      setup_tenants((1 << MODE_BUDGET) | (1 << MODE_TENANT) | (1 << MODE_PWRCAP) | (1 << MODE_RH_STEER));
      raa_to_dram();
      start_rh();
      start_watch();
      rfm_delay(300);
      hammer(0, 0, '{5, 17});
      hammer(1, 3, '{2});
      env.start_traffic();
      run_for(1000);
      watch_from = env.cycle;
      run_for(4000);
      pwr_vif.emergency = 1'b1;
      run_for(3000);
      pwr_vif.emergency = 1'b0;
      run_for(2000);
      set_bound("combined", watch_from, passes);
      env.drain_traffic();
      tally_summary("combined");
      foreach (with_cause[i]) with_cause[i] = count_withheld(CAUSE_STEER | (1 << i), 0);
      $display("MEASURED %s seed=%0d steered_with rank=%0d subch=%0d chan=%0d tenant=%0d emergency=%0d steering_alone=%0d",
               name, seed, with_cause[0], with_cause[1], with_cause[2], with_cause[3], with_cause[5],
               count_withheld(CAUSE_STEER, 1));
      tenant_summary();
      if (count_withheld(CAUSE_STEER, 1) == 0) fail("no activate was refused by steering alone");
      if (with_cause[0] + with_cause[1] + with_cause[2] + with_cause[3] == 0)
        fail("no activate was refused by steering together with a budget");
      check_tenant_withheld();
    endtask

    function void tenant_summary();
      $display("MEASURED %s seed=%0d causes rank=%0d subch=%0d chan=%0d tenant=%0d emergency=%0d steering=%0d split_errors=%0d",
               name, seed, env.model.cause_count[0], env.model.cause_count[1], env.model.cause_count[2],
               env.model.cause_count[3], env.model.cause_count[5], env.model.cause_count[7], env.model.split_errors);
      if (env.model.split_errors != 0) fail("tenant withholds with the demand within the headroom");
    endfunction
  endclass

  // RESET IN MID-HAMMER: the block is reset while steering holds a hammered bank. After reset
  // the mode is out of force, every bank is hot (its count is RAAMMT), the hot mask follows the
  // counts down as refresh lowers them, and steering works again once the mode is committed. A
  // reset of one cycle then comes while most banks are cold, and every bank reads hot after it.
  // The mask at the port is 0 in every reset cycle and all ones in the first three after each.
  class test_rh_reset extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    task reset_block(int len);
      env.reset_at(env.cycle + 1, len);
      run_for(len + 2);
      regs = new();
      rh_reset();
      env.dram.set_raa(32, 96, 32);
      if (env.model.rh.in_force) fail("steering still in force after the reset");
    endtask

    virtual task body();
      int passes, long_len = 2 + 5 * seed, cold_long;
      base_setup(1024);
      write_raa(48, 96, 8);
      write_rh(24, 48, 2);
      start_rh();
      commit_mode(1 << MODE_RH_STEER);
      rfm_delay(300);
      hammer(0, 0, '{5, 9});
      env.start_traffic();
      run_for(3000 + 97 * seed);
      if (!env.model.rh.in_force) fail("steering not in force before the reset");

      // reset with the hammer running; registers and the DRAM thresholds return to reset values
      reset_block(long_len);
      cold_long = cold_before_reset;
      run_for(2000);
      base_setup(1024);
      write_raa(48, 96, 8);
      write_rh(24, 48, 2);
      commit_mode(1 << MODE_RH_STEER);
      watch_from = env.cycle;
      run_for(4000);
      set_bound("after_reset", watch_from, passes);

      // a reset of one cycle, the counts as the hammer and refresh left them
      reset_block(1);
      run_for(300);
      env.drain_traffic();
      tally_summary("after_reset");
      $display("MEASURED %s seed=%0d reset_lengths=%0d,1 mask_reset_cycles=%0d mask_first_cycles=%0d mask_errors=%0d cold_banks_before_reset=%0d,%0d",
               name, seed, long_len, mask_reset_cycles, mask_first_cycles, mask_wrong, cold_long, cold_before_reset);
      if (tally.hot_steered == 0) fail("no hot activate was refused by steering after the reset");
      if (env.resets < 3) fail("the block was not reset twice in the hammer");
      if (mask_reset_cycles != long_len + 1) fail($sformatf("the mask was read in %0d reset cycles of %0d", mask_reset_cycles, long_len + 1));
      if (mask_first_cycles != 6) fail($sformatf("the mask was read in %0d of the six first cycles after reset", mask_first_cycles));
      if (cold_before_reset <= 0) fail("no bank was cold before the reset of one cycle");
    endtask
  endclass

  // TRANSPARENCY: the random traffic of path_random with steering in force and RH_HOT at
  // RAAMMT - 1. Refresh management keeps every count far below it, so no bank is hot once the
  // counts of reset have been lowered, and nothing is delayed.
  class test_rh_transparency extends test_path_random;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      cfg.traffic_cycles = 8000;
      mode = NUM_MODES'(1 << MODE_RH_STEER);
    endfunction

    virtual task body();
      longint steered;
      reg_write(REG_RH_HOT, 95);
      reg_write(REG_RH_GAP, 1 + $urandom_range(200));
      reg_write(REG_RH_BURST, 1 + $urandom_range(3));
      program_mode(mode);
      env.run_traffic(cfg.traffic_cycles);
      steered = env.model.rh.n_steered[0].sum() + env.model.rh.n_steered[1].sum();
      $display("MEASURED %s seed=%0d in_force=%0d delayed=%0d steered_cycles=%0d throttled=%0d", name, seed,
               env.model.rh.in_force, env.sb.delayed, steered, env.sb.throttled);
      if (!env.model.rh.in_force) fail("steering not in force");
      if (env.sb.delayed != 0) fail($sformatf("%0d commands delayed with no bank hot", env.sb.delayed));
      if (steered != 0 || env.sb.throttled != 0) fail("a command was throttled with no bank hot");
    endtask
  endclass

  // H1: the static budget and steering, the channel at its last units. Subchannel 0 offers only a
  // hammer of one hot bank with a bucket that is nearly always empty, subchannel 1 cold activates.
  // A steered activate sets no split flag and clears the one its own channel withhold set, so the
  // other subchannel's cold activates take the channel's units. Under the earlier rule the flag
  // of subchannel 0 never cleared and subchannel 1 passed only by minimum share or forcing.
  class test_rh_h1_split extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int passes, limit = 40 + 8 * seed, most_sub1 = 0, fewest_sub1 = 1 << 30, windows = 0;
      longint held_steered = 0, longest = 0, run = 0, first, last;
      base_setup('hFFFF);
      set_all_limits(ceiling_c(), 2 * ceiling_c(), limit, 1);
      reg_write(REG_EMER_ACT_LIMIT, 1);
      write_raa(64, 96, 4);
      write_rh(8, 256, 1);
      start_rh();
      commit_mode((1 << MODE_BUDGET) | (1 << MODE_RH_STEER));
      rfm_delay(200);
      ranks_of(0, 0);
      ranks_of(1, 4'b1110);
      hammer(0, 0, '{5}, 3);
      env.start_traffic();
      run_for(2000);
      watch_from = env.cycle;
      first = env.model.tb.bucket + NUM_BUCKETS;

      // the flag of subchannel 0 while its remembered activate is refused by steering
      repeat (12000) begin
        run_for(1);
        if (env.model.budget.flag[0] && env.last_pred != null && env.last_pred.seen() && steered_flag(0)) begin
          held_steered++;
          run++;
          if (run > longest) longest = run;
        end else run = 0;
      end
      last = env.model.tb.bucket - 1;
      for (longint k = first; k <= last; k++) begin
        int n = env.model.window_acts(1, -1, k);
        windows++;
        if (n > most_sub1) most_sub1 = n;
        if (n < fewest_sub1) fewest_sub1 = n;
      end

      // an emergency while subchannel 0 holds its flag: its activate is refused by the emergency
      // limit, which no headroom frees, and the flag clears
      repeat (6) begin
        int waited = 0;
        while (!env.model.budget.flag[0] && waited < 3000) begin
          run_for(1);
          waited++;
        end
        pwr_vif.emergency = 1'b1;
        run_for(40);
        pwr_vif.emergency = 1'b0;
        run_for(200);
      end
      set_bound("h1", watch_from, passes);
      env.drain_traffic();
      tally_summary("h1");
      $display("MEASURED %s seed=%0d chan_limit=%0d windows=%0d sub1_acts_per_window=%0d..%0d flag_kept_on_a_steered_activate=%0d longest_run=%0d flag_clears pass=%0d split_clear=%0d",
               name, seed, limit, windows, fewest_sub1, most_sub1, held_steered, longest,
               env.model.budget.clears_by_pass[0], env.model.budget.clears_by_rule[0]);
      if (windows == 0) fail("no whole window to measure");
      if (env.model.budget.clears_by_rule[0] == 0) fail("no flag of subchannel 0 was cleared by split_clear");
      if (tally.hot_steered == 0) fail("no hot activate was refused by steering");
      if (longest > 8) fail($sformatf("the flag of subchannel 0 stayed set for %0d cycles on an activate refused by steering", longest));
    endtask

    // Subchannel s's flag remembers an activate that the last decision refused by steering
    function bit steered_flag(int s);
      tq_pred p = env.last_pred;
      tq_offer o = env.last_offer;
      if (o == null) return 0;
      for (int j = 0; j < NUM_CAND; j++)
        if (o.valid[s][j] && tq_decode(o.ca0[s][j]) == CLS_ACT && int'(o.cs[s][j]) == env.model.budget.flag_rank[s] &&
            int'(o.ca0[s][j][CA_BA_LSB+:BA_W+BG_W]) == env.model.budget.flag_bank[s] && p.outcome[s][j] == OUT_THROTTLE &&
            (p.cause[s][j] & CAUSE_STEER) != 0)
          return 1;
      return 0;
    endfunction
  endclass

  // H2: rank 0 runs only a two-bank hammer with RH_GAP 512, RH_BURST 2 and MIN_SHARE 8 per
  // 1,024-cycle window, so about eight charged minimum-share passes meet two tokens a window. The
  // debt stops at -RH_BURST and the charges below it are dropped and counted. After the hammer,
  // with cold activates keeping the rank above its minimum share, a sparse activate to a hammered
  // bank, still hot, passes on a token once RH_BURST + 1 refills have come. Without the floor the
  // debt of the hammer would refuse it for tens of thousands of cycles.
  class test_rh_h2_floor extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int passes, sparse_plain = 0, sparse_steered = 0, deepest = 0;
      longint stop_at;
      base_setup('hFFFF);
      reg_write(REG_MIN_SHARE, 8);
      write_raa(96, 96, 1);
      write_rh(24, 512, 2);
      start_rh();
      commit_mode(1 << MODE_RH_STEER);
      rfm_delay(0);
      ranks_of(0, 4'b1110);
      ranks_of(1, 4'b1111);
      hammer(0, 0, '{5, 6});
      env.start_traffic();
      watch_from = env.cycle;
      repeat (10) begin
        run_for(1024);
        if (env.model.rh.token[0][0] < deepest) deepest = env.model.rh.token[0][0];
      end
      set_bound("hammer", watch_from, passes);
      $display("MEASURED %s seed=%0d hammer: dropped=%0d deepest_token=%0d hot_share=%0d hot_plain=%0d hot_steered=%0d",
               name, seed, env.model.rh.n_dropped, deepest, tally.hot_share, tally.hot_plain, tally.hot_steered);
      if (env.model.rh.n_dropped == 0) fail("no charge was dropped at the floor");
      if (deepest < -rh_burst) fail($sformatf("the debt of rank 0 went to %0d, below -RH_BURST", deepest));

      // cold traffic on rank 0 keeps it above its minimum share; the hammered banks stay hot
      hammer_off(0);
      ranks_of(0, 4'b0001);
      begin
        tq_cmd_cfg c = new env.sched[0].cfg;
        c.req_rate = 2;
        env.sched[0].cfg = c;
      end
      stop_at = env.cycle;
      run_for((rh_burst + 1) * rh_gap + 64);
      hammer(0, 0, '{5, 6}, 1);
      env.sched[0].hammer_on = 1'b0;
      for (int k = 0; k < 6; k++) begin
        int before_plain = env.model.rh.pass_cycle[0][0].size();
        longint before_steered = tally.hot_steered;
        if (env.model.refg.hot_bank[0][0][5] == 0) note("bank 5 of rank 0 is no longer hot");
        env.sched[0].hammer_on = 1'b1;
        run_for(24);
        env.sched[0].hammer_on = 1'b0;
        run_for(rh_gap + 40);
        sparse_plain += env.model.rh.pass_cycle[0][0].size() > before_plain;
        sparse_steered += tally.hot_steered > before_steered;
      end
      env.drain_traffic();
      tally_summary("h2");
      $display("MEASURED %s seed=%0d after_hammer: sparse_rounds=6 with_a_token_pass_of_rank_0=%0d with_a_steered_leave_out=%0d",
               name, seed, sparse_plain, sparse_steered);
      if (sparse_plain < 3) fail($sformatf("only %0d of 6 sparse hot activates to rank 0 after the hammer passed on a token", sparse_plain));
      quiet();
      expect_reg(REG_RH_DROPPED, 32'(env.model.rh.n_dropped), "RH_DROPPED");
    endtask
  endclass

  // H3: RH_HOT raised from 32 to 96 (clamped to 95) under a hammer of many banks whose counts lie
  // between the two. The old threshold stays in force while the gap halves per bucket down to one
  // cycle, so the banks do not all turn cold at once and the bound holds with the ramped gap.
  class test_rh_h3_release extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int passes, hot_before = 0, hot_late = 0, steps = 0;
      longint commit_at, applied = -1;
      base_setup(1024);
      write_raa(96, 96, 2);
      write_rh(32, 64, 2);
      start_rh();
      commit_mode(1 << MODE_RH_STEER);
      rfm_delay(0);
      ranks_of(0, 4'b0000);
      hammer(0, 0, '{1, 4, 9, 14, 19, 22, 27, 30}, 1);
      env.start_traffic();
      run_for(5000 + 200 * seed);
      watch_from = env.cycle;
      for (int b = 0; b < NUM_BANKS; b++) hot_before += env.model.refg.hot_bank[0][0][b];
      write_rh(96, 64, 2);
      reg_commit();
      commit_at = env.cycle;
      while (env.model.rh.hot_level != 95 && env.cycle < commit_at + 2000) run_for(1);
      applied = env.cycle;
      for (int b = 0; b < NUM_BANKS; b++) hot_late += env.model.refg.hot_bank[0][0][b];
      run_for(1500);
      set_bound("release", watch_from, passes);
      env.drain_traffic();
      tally_summary("h3");
      foreach (env.model.rh.set_cycle[i]) steps += env.model.rh.set_cycle[i] >= watch_from;
      $display("MEASURED %s seed=%0d hot_banks_before=%0d threshold_applied_after=%0d cycles hot_banks_just_before_it=%0d setting_changes=%0d",
               name, seed, hot_before, applied - commit_at, hot_late, steps);
      if (hot_before < 4) fail($sformatf("only %0d banks of rank 0 were hot before the commit", hot_before));
      if (env.model.rh.hot_level != 95) fail("the raised RH_HOT never came into force");
      // six halvings from 64 cycles, one per bucket, then the release
      if (applied - commit_at < 5 * bucket_len) fail($sformatf("RH_HOT applied %0d cycles after the commit, before the ramp", applied - commit_at));
    endtask
  endclass

  // H4: STARVE_BOUND 1,024 and RH_HOT 24. The scheduler follows the hot mask for bank 5 of rank
  // 0: an activate left out while the bank is hot puts the bank aside for 1,500 cycles, past the
  // age at which it would expire. Bank 6 of the rank keeps the bucket empty. The age of bank 5
  // restarts at the first tick with no offer to it, so the activate offered again is not forced.
  class test_rh_h4_defer extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int passes, deferrals = 0, checked = 0, forced_on_return = 0;
      longint forced_before;
      bit [31:0] data;
      base_setup(1024);
      write_raa(96, 96, 2);
      write_rh(24, 64, 1);
      start_rh();
      commit_mode(1 << MODE_RH_STEER);
      rfm_delay(0);
      ranks_of(0, 4'b0000);
      hammer(0, 0, '{5, 6}, 1);
      env.sched[0].follow_hot = 1'b1;
      env.sched[0].follow_mask = 32'h1 << 5;
      env.sched[0].defer_cycles = 1500;
      env.start_traffic();
      watch_from = env.cycle;
      forced_before = tally.forced_at[0][0][5];
      fork
        watch_returns(deferrals, checked, forced_on_return);
      join_none
      run_for(12000);
      env.drain_traffic();
      set_bound("defer", watch_from, passes);
      tally_summary("h4");
      $display("MEASURED %s seed=%0d deferrals=%0d returns_checked=%0d forced_on_return=%0d forced_bank5=%0d forced_bank6=%0d age_restarts=%0d of_expired_ages=%0d",
               name, seed, env.sched[0].n_deferred, checked, forced_on_return, tally.forced_at[0][0][5],
               tally.forced_at[0][0][6], env.model.restarts, env.model.expired_restarts);
      if (checked == 0) fail("bank 5 was never offered again after a deferral");
      if (forced_on_return != 0) fail($sformatf("%0d activates to bank 5 were forced when offered again after a deferral", forced_on_return));
      if (env.model.restarts == 0) fail("no starvation age restarted");
      quiet();
      expect_reg(REG_FORCED_PASSES, 32'(forced(0) + forced(1) + forced(2)), "FORCED_PASSES");
    endtask

    // The first offer of bank 5 after each deferral: neither forced nor passed on an expired age
    task watch_returns(ref int deferrals, ref int checked, ref int forced_on_return);
      longint seen_until = -1;
      forever begin
        tq_pred p;
        tq_offer o;
        @(env.tick);
        p = env.last_pred;
        o = env.last_offer;
        if (p == null || o == null || !p.seen()) continue;
        for (int j = 0; j < NUM_CAND; j++) begin
          longint from = env.sched[0].defer_from[0][5];
          if (!o.valid[0][j] || tq_decode(o.ca0[0][j]) != CLS_ACT || int'(o.cs[0][j]) != 0 ||
              int'(o.ca0[0][j][CA_BA_LSB+:BA_W+BG_W]) != 5)
            continue;
          if (from < 0 || from <= seen_until || o.cycle < from + 1500) continue;
          seen_until = from;
          checked++;
          if (p.outcome[0][j] == OUT_PASS_FORCED) forced_on_return++;
          $display("INFO %s bank 5 left out in offer %0d, offered again in %0d: %s", name, from, o.cycle,
                   tq_out_name(p.outcome[0][j]));
        end
      end
    endtask
  endclass

  // H5: RH_BURST 1 and RH_GAP 16. A hot activate that takes a full bucket's token in a refill
  // cycle is followed by another in the next cycle, two passes in an interval of two cycles. The
  // bound RH_BURST + ceil((t - 1) / G) allows it, RH_BURST + floor(t / G) does not. The hammer
  // offers a hot activate only after a quiet stretch of two gaps, at a cycle chosen from the
  // refill timer, so the case arises every round.
  class test_rh_h5_bound extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int passes, pairs = 0, rounds = 0;
      longint intervals;
      base_setup(1024);
      write_raa(96, 96, 1);
      write_rh(8, 16, 1);
      start_rh();
      commit_mode(1 << MODE_RH_STEER);
      rfm_delay(0);
      ranks_of(0, 4'b0000);
      ranks_of(1, 4'b0000);
      // warm two banks in different bank groups up to the threshold
      hammer(0, 0, '{5, 9}, 1);
      env.start_traffic();
      run_for(400);
      hammer_off(0);
      watch_from = env.cycle;
      repeat (40) begin
        longint pair_from = env.cycle;
        run_for(2 * rh_gap + 8);
        if (!env.model.refg.hot_bank[0][0][5] || !env.model.refg.hot_bank[0][0][9]) begin
          note("a hammered bank is not hot, round skipped");
          continue;
        end
        rounds++;
        fire_pair();
        run_for(40);
        pairs += count_pairs(pair_from, env.cycle);
      end
      check_bound("pairs", watch_from, env.cycle - 1, intervals, passes);
      env.drain_traffic();
      tally_summary("h5");
      $display("MEASURED %s seed=%0d rounds=%0d pairs_in_consecutive_cycles=%0d plain_hot_passes=%0d intervals=%0d",
               name, seed, rounds, pairs, passes, intervals);
      if (pairs == 0) fail("no two hot activates passed in consecutive cycles on a full bucket");
    endtask

    // Offer hot activates to banks 5 and 9 so that the first decision falls in a refill cycle.
    // After the step of cycle c the model's timer is that of cycle c, and the scheduler offers in
    // the next step, for a decision two cycles later.
    task fire_pair();
      int wait_for;
      wait_for = (rh_gap - 4 - env.model.rh.timer + 4 * rh_gap) % rh_gap;
      run_for(wait_for);
      hammer(0, 0, '{5, 9}, 1);
      run_for(1);
      hammer_off(0);
    endtask

    // Plain hot passes of rank 0 in consecutive decision cycles
    function int count_pairs(longint from, longint to);
      int n = 0;
      longint prev = -10;
      foreach (env.model.rh.pass_cycle[0][0][i]) begin
        longint c = env.model.rh.pass_cycle[0][0][i];
        if (c < from || c > to) continue;
        if (c == prev + 1) n++;
        prev = c;
      end
      return n;
    endfunction
  endclass

  // HOW CLOSE A HAMMERED BANK COMES TO RAAMMT: the largest count of the DRAM model's own RAA
  // counters on the hammered banks, with steering off and on, at two refresh-management delays of
  // the scheduler. The figures are printed; each phase must stay below RAAMMT with steering on.
  class test_rh_figure extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int delays[2] = '{200, 800};
      int most[2][2];
      base_setup(1024);
      write_raa(32, 96, 8);
      write_rh(40, 64, 2);
      start_rh();
      commit_mode(0);
      ranks_of(0, 4'b1110);
      hammer(0, 0, '{5, 9});
      env.start_traffic();
      foreach (delays[k]) begin
        for (int on = 0; on < 2; on++) begin
          rfm_delay(delays[k]);
          reg_write(REG_MODE, on ? 1 << MODE_RH_STEER : 0);
          reg_commit();
          run_for(1500);
          env.dram.clear_max();
          run_for(6000);
          most[k][on] = env.dram.bank_max[0][0][5] > env.dram.bank_max[0][0][9] ? env.dram.bank_max[0][0][5] :
                        env.dram.bank_max[0][0][9];
          $display("MEASURED %s seed=%0d rfm_delay=%0d steering=%0s largest_count=%0d raammt=%0d rh_hot=%0d rh_gap=%0d rh_burst=%0d",
                   name, seed, delays[k], on ? "on" : "off", most[k][on], raammt, rh_hot, rh_gap, rh_burst);
        end
      end
      env.drain_traffic();
      tally_summary("figure");
      foreach (delays[k]) begin
        if (most[k][1] >= raammt) fail($sformatf("a hammered bank reached RAAMMT with steering on at delay %0d", delays[k]));
        if (most[k][0] < raaimt) fail($sformatf("the hammer never took a bank to RAAIMT with steering off at delay %0d", delays[k]));
      end
    endtask
  endclass

  // STATISTICS THROUGH APB: RH_WITHHELD, RH_DROPPED and RAA_LEFT_OUT against the model after a
  // hammer, RH_HOT_BANKS and RH_FORCE in a quiet spell, then RAAMMT lowered under the counts of
  // the hammered banks while steering is in force: RH_STATUS.MMT_REACHED, INT_STATUS.RH_MMT (with
  // its enable clear and then set on irq_o) and one event-log entry of code 10 per rank, naming
  // the lowest bank whose block rose.
  class test_rh_stats extends tq_rh_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int args[$], values[$], want_arg[$], want_bank[$];
      longint times[$];
      bit [31:0] data;
      int top = 0;
      base_setup(1024);
      write_raa(64, 96, 4);
      write_rh(24, 64, 1);
      start_rh();
      commit_mode(1 << MODE_RH_STEER);
      rfm_delay(600);
      hammer(0, 1, '{5, 9});
      hammer(1, 2, '{12});
      env.start_traffic();
      run_for(6000 + 250 * seed);
      quiet();
      check_counters();
      check_readouts();
      if (env.model.rh.n_steered[0][1] == 0) fail("no cycle with a steered activate of rank 0.1");
      if (env.model.rh.n_dropped == 0) fail("no dropped charge");
      expect_reg(REG_RH_STATUS, 32'h0, "RH_STATUS");
      empty_log();

      // RAAMMT lowered under the counts of the hammered banks: their blocks rise in force
      for (int b = 0; b < NUM_BANKS; b++)
        if (env.model.refg.raa[0][1][b] > top) top = env.model.refg.raa[0][1][b];
      if (top <= rh_hot + 1) fail($sformatf("the hammered banks reached only %0d", top));
      if (seed % 2 == 0) reg_write(REG_INT_ENABLE, 32'h1 << INT_RH_MMT);
      write_raa(top - 1 < 64 ? top - 1 : 64, top - 1, 4);
      reg_commit();
      raa_to_dram();
      env.wait_cycles(8);
      foreach (env.model.rh.mmt_events[i]) begin
        want_arg.push_back(env.model.rh.mmt_events[i].index);
        want_bank.push_back(env.model.rh.mmt_events[i].bank);
      end
      $display("MEASURED %s seed=%0d raammt=%0d mmt_events=%0d irq=%0d", name, seed, top - 1,
               env.model.rh.mmt_events.size(), vif.irq);
      if (want_arg.size() == 0) fail("the model saw no block rise in force");
      expect_reg(REG_RH_STATUS, 32'h1, "RH_STATUS");
      reg_read(REG_INT_STATUS, data);
      if (data[INT_RH_MMT] !== 1'b1) fail("INT_STATUS.RH_MMT not set");
      if ((seed % 2 == 0) != (vif.irq === 1'b1)) fail($sformatf("irq_o reads %b with the RH_MMT enable %0d", vif.irq, seed % 2 == 0));
      log_entries(10, args, values, times);
      if (args.size() != want_arg.size()) fail($sformatf("%0d log entries of code 10, the model gives %0d", args.size(), want_arg.size()));
      foreach (args[i]) begin
        int k = -1;
        foreach (want_arg[m]) if (want_arg[m] == args[i]) k = m;
        if (k < 0 || values[i] != want_bank[k])
          fail($sformatf("log entry of code 10 for rank index %0d names bank %0d", args[i], values[i]));
        else $display("INFO %s log code 10 rank index %0d bank %0d time %0d", name, args[i], values[i], times[i]);
      end

      // W1C clears the flag and the cause
      reg_write(REG_RH_STATUS, 32'h1);
      reg_write(REG_INT_STATUS, 32'h1 << INT_RH_MMT);
      expect_reg(REG_RH_STATUS, 32'h0, "RH_STATUS after the write of 1");
      reg_write(REG_INT_ENABLE, 32'h0);
      resume();
      run_for(1000);
      env.drain_traffic();
      tally_summary("stats");
    endtask
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_rh_bound t1;
    test_rh_settings t2;
    test_rh_combined t3;
    test_rh_reset t4;
    test_rh_transparency t5;
    test_rh_h1_split t6;
    test_rh_h2_floor t7;
    test_rh_h3_release t8;
    test_rh_h4_defer t9;
    test_rh_h5_bound t10;
    test_rh_figure t11;
    test_rh_stats t12;
    case (name)
      "rh_bound": begin t1 = new(name, vif, avif, seed); return t1; end
      "rh_settings": begin t2 = new(name, vif, avif, seed); return t2; end
      "rh_combined": begin t3 = new(name, vif, avif, seed); return t3; end
      "rh_reset": begin t4 = new(name, vif, avif, seed); return t4; end
      "rh_transparency": begin t5 = new(name, vif, avif, seed); return t5; end
      "rh_h1_split": begin t6 = new(name, vif, avif, seed); return t6; end
      "rh_h2_floor": begin t7 = new(name, vif, avif, seed); return t7; end
      "rh_h3_release": begin t8 = new(name, vif, avif, seed); return t8; end
      "rh_h4_defer": begin t9 = new(name, vif, avif, seed); return t9; end
      "rh_h5_bound": begin t10 = new(name, vif, avif, seed); return t10; end
      "rh_figure": begin t11 = new(name, vif, avif, seed); return t11; end
      "rh_stats": begin t12 = new(name, vif, avif, seed); return t12; end
      default: return null;
    endcase
  endfunction
endpackage
