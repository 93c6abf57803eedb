package tq_stats_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;

  `include "dv/env/stats/tq_stats_telem.svh"
  `include "dv/env/stats/tq_stats_monitor.svh"

  // BASE TEST
  class tq_stats_test extends tq_top_test;
    // log sources: commit, power, emergency, 2 steps, 8 ranks, 4 lanes and the tenants
    localparam int ROUND_ROBIN = 17 + NUM_TENANTS;
    localparam bit [31:0] ALL_CAUSES = (1 << NUM_INT) - 1;
    tq_stats_monitor mon;
    tq_stats_stream power;
    tq_stats_stream temp[NUM_DIMMS];
    tq_stats_dimm dimm[NUM_DIMMS];
    int src = SRC_NONE;
    int safe_step = 4;
    int therm_up[4] = '{'h500, 'h550, 'h5A0, 'h5F0};
    int hyst = 'h20;
    int filter_len = 2;
    longint stats_accesses;
    longint log_cutoff;  // events from here on may be missing from the last read-out

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
      power = new();
      foreach (temp[d]) temp[d] = new();
      foreach (dimm[d]) dimm[d] = new();
      power.mask = 'hFFFF;
      power.min = 0;
      power.max = 60000;
      power.slew = 4000;
      power.stale = 2048;
      power.stuck = 16;
      power.bad_run = 4;
      power.good_run = 8;
      foreach (temp[d]) begin
        temp[d].mask = 'hFFFF;
        temp[d].min = -640;
        temp[d].max = 'h7D0;
        temp[d].slew = 'h50;
        temp[d].stale = 32768;
        temp[d].stuck = 255;
        temp[d].bad_run = 4;
        temp[d].good_run = 8;
      end
    endfunction

    // Throttle traffic with reserved encodings mixed in
    virtual function void configure();
      saturating_traffic(85, 10, 50);
      cfg.p_unknown = 20;
      cfg.budget_cycles = 400000;
    endfunction

    function longint now();
      return env.cycle - 1;
    endfunction

    task start();
      mon = new(env, vif, avif);
      mon.release_cycle = env.release_cycle;
      mon.run();
      foreach (env.sched[s]) begin
        env.sched[s].enabled = 1'b1;
        env.sched[s].traffic_on = 1'b0;
      end
      env.wait_cycles(2);
    endtask

    // Long estimation period, so the power source is telemetry or none
    task base_setup(int starve = 16'hFFFF);
      reg_write(REG_WINDOW, 16);
      reg_write(REG_EST_PERIOD, 20'hFFFFF);
      reg_write(REG_STARVE_BOUND, starve);
      reg_write(REG_RAMP, {6'h0, 10'd1023, 16'hFFFF});
      env.starve_bound = starve;
    endtask

    // Tight activate budget and bandwidth caps under both throttles
    task throttle_setup(int starve);
      base_setup(starve);
      for (int s = 0; s < NUM_SUBCH; s++)
        for (int r = 0; r < NUM_RANKS; r++)
          reg_write(REG_RANK_ACT_LIMIT0 + 12'(4 * (4 * s + r)), $urandom_range(12, 4));
      reg_write(REG_MIN_SHARE, 1);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        reg_write(REG_RD_CAP0 + 12'(4 * s), {6'h0, 10'($urandom_range(8, 2)), 6'h0, 10'($urandom_range(48, 8))});
        reg_write(REG_WR_CAP0 + 12'(4 * s), {6'h0, 10'($urandom_range(6, 2)), 6'h0, 10'($urandom_range(24, 4))});
      end
      reg_write(REG_MODE, (1 << MODE_BUDGET) | (1 << MODE_BWCAP));
      commit();
    endtask

    task commit();
      reg_commit();
      mon.expect_log(1, 0, 0, env.commit_cycle);
    endtask

    // STATISTICS ACCESS
    // Every access to the block must have three wait states
    task stats_access(bit is_write, bit [11:0] addr, inout bit [31:0] data, output longint first,
                      input bit [3:0] strb = 4'hF, input bit [2:0] prot = 3'b001, input bit want_err = 0);
      bit slverr;
      @(posedge avif.clk);
      if (is_write) apb.write(addr, data, slverr, strb, prot);
      else apb.read(addr, data, slverr);
      first = mon.last_first;
      stats_accesses++;
      if (slverr != want_err)
        fail($sformatf("%s of 0x%03h: PSLVERR %0d, expected %0d", is_write ? "write" : "read", addr, slverr, want_err));
      if (!prot[0] && is_write) begin
        if (apb.last_wait != 0) fail($sformatf("unprivileged write of 0x%03h took %0d wait states", addr, apb.last_wait));
      end else if (apb.last_wait != 3)
        fail($sformatf("%s of 0x%03h took %0d wait states, expected 3", is_write ? "write" : "read", addr,
                       apb.last_wait));
    endtask

    task stats_read(bit [11:0] addr, output bit [31:0] data, output longint first, input bit want_err = 0);
      data = 0;
      stats_access(1'b0, addr, data, first, 4'h0, 3'b001, want_err);
    endtask

    task stats_write(bit [11:0] addr, bit [31:0] data, output longint first, input bit [3:0] strb = 4'hF,
                     input bit [2:0] prot = 3'b001, input bit want_err = 0);
      stats_access(1'b1, addr, data, first, strb, prot, want_err);
    endtask

    int events_at_a, events_after_a;  // increments of the last checked or loaded counter in a and a + 1

    task check_counter(int i, output bit [31:0] seen);
      longint a;
      bit [31:0] expected;
      stats_read(tq_stats_monitor::address(i), seen, a);
      events_at_a = mon.events_in(i, a);
      events_after_a = mon.events_in(i, a + 1);
      expected = mon.value_at(i, a);
      if (seen !== expected)
        fail($sformatf("%s read in access cycle %0d: expected %0d seen %0d", tq_stats_monitor::counter_name(i), a,
                       expected, seen));
    endtask

    task load_counter(int i, bit [31:0] data, bit [3:0] strb = 4'hF);
      longint a;
      stats_write(tq_stats_monitor::address(i), data, a, strb);
      events_at_a = mon.events_in(i, a);
      events_after_a = mon.events_in(i, a + 1);
      mon.load(i, a, data, strb);
    endtask

    task check_all_counters();
      bit [31:0] seen;
      for (int i = 0; i < tq_stats_monitor::NUM_COUNTERS; i++) check_counter(i, seen);
    endtask

    task print_counters();
      for (int i = 0; i < tq_stats_monitor::NUM_COUNTERS; i++)
        if (mon.total[i] != 0) $display("MEASURED %s seed=%0d %s events=%0d", name, seed,
                                        tq_stats_monitor::counter_name(i), mon.total[i]);
    endtask

    // INTERRUPTS
    task irq_setup(int cause);
      reg_write(REG_INT_ENABLE, 0);
      reg_write(REG_INT_STATUS, ALL_CAUSES);
      reg_write(REG_INT_ENABLE, 1 << cause);
      env.wait_cycles(2);
      foreach (mon.cause_at[c]) mon.cause_at[c].delete();
      mon.irq_rises.delete();
    endtask

    // The first rise of irq_o against the first expected set cycle of the cause, then W1C
    task irq_check(int cause, string what, bit exact = 1);
      bit [31:0] data;
      longint expected, seen, cleared;
      bit again = 1'b0;
      for (int i = 0; i < 64 && mon.cause_at[cause].size() == 0; i++) env.wait_cycles(1);
      if (mon.cause_at[cause].size() == 0) begin
        fail($sformatf("%s: no event of the cause was produced", what));
        return;
      end
      expected = mon.cause_at[cause][0];
      while (now() < expected + 16) env.wait_cycles(1);
      if (mon.irq_rises.size() == 0) begin
        fail($sformatf("%s: irq_o never rose, INT_STATUS expected from cycle %0d", what, expected));
        return;
      end
      seen = mon.irq_rises[0];
      $display("MEASURED %s seed=%0d irq=%s expected_cycle=%0d seen_cycle=%0d", name, seed, what, expected, seen);
      if (exact && seen != expected) fail($sformatf("%s: irq_o rose in cycle %0d, expected %0d", what, seen, expected));
      if (!exact && (seen < expected - 2 || seen > expected + 8))
        fail($sformatf("%s: irq_o rose in cycle %0d, far from %0d", what, seen, expected));
      reg_read(REG_INT_STATUS, data);
      if (data[cause] !== 1'b1) fail($sformatf("%s: INT_STATUS reads %h", what, data));
      // a cause that fires again after the W1C sets the bit again
      reg_write(REG_INT_STATUS, 1 << cause);
      cleared = mon.last_first;
      env.wait_cycles(2);
      reg_read(REG_INT_STATUS, data);
      foreach (mon.cause_at[cause][i]) again |= mon.cause_at[cause][i] > cleared && mon.cause_at[cause][i] <= mon.last_first;
      if (data[cause] !== again) fail($sformatf("%s: INT_STATUS reads %h after W1C in cycle %0d, expected bit %0d", what,
                                                data, cleared, again));
      if (!again && vif.irq !== 1'b0) fail($sformatf("%s: irq_o still high after W1C", what));
    endtask

    // TELEMETRY
    task drive_power(int value, int status = 0);
      int used, reason;
      longint t;
      update_stale();
      pwr_vif.pwr_valid = 1'b1;
      pwr_vif.pwr_sample = 16'(value);
      pwr_vif.pwr_status = 16'(status);
      t = now();
      env.wait_cycles(1);
      pwr_vif.pwr_valid = 1'b0;
      reason = power.check(t, value, status, used);
      if (reason >= 0) begin
        mon.add(tq_stats_monitor::C_PT + reason, t + 2);
        mon.expect_cause(INT_TELEM_REJECT, t + 4);
      end
      source_after(t + 2);
    endtask

    function void source_after(longint c);
      int next = power.healthy ? SRC_TELEM : SRC_NONE;
      if (next == src) return;
      mon.expect_log(2, 0, next, c);
      if (src == SRC_TELEM) begin
        mon.add(tq_stats_monitor::C_FALLBACK, c);
        mon.expect_cause(INT_FALLBACK, c + 2);
      end
      src = next;
    endfunction

    // Stale time-outs that have fallen due, in the order they fell
    function void update_stale();
      longint power_due = power.armed ? power.last_strobe + power.stale + 2 : -1;
      longint temp_due[NUM_DIMMS];
      foreach (temp[d]) temp_due[d] = temp[d].armed ? temp[d].last_strobe + temp[d].stale + 2 : -1;
      if (power_due >= 0 && now() > power_due) begin
        mon.add(tq_stats_monitor::C_PT + REJ_STALE, power_due);
        mon.expect_cause(INT_TELEM_REJECT, power_due + 2);
        power.expire();
        source_after(power_due);
      end
      foreach (temp[d])
        if (temp_due[d] >= 0 && now() > temp_due[d]) begin
          if (!(d == 1 && temp_due[0] == temp_due[1])) begin
            mon.add(tq_stats_monitor::C_TT + REJ_STALE, temp_due[d]);
            mon.expect_cause(INT_TELEM_REJECT, temp_due[d] + 2);
          end
          temp[d].expire();
          set_step(d, safe_step, temp_due[d] + 1);
        end
    endfunction

    task wait_stale();
      longint due = -1;
      if (power.armed) due = power.last_strobe + power.stale + 2;
      foreach (temp[d]) if (temp[d].armed && temp[d].last_strobe + temp[d].stale + 2 > due)
        due = temp[d].last_strobe + temp[d].stale + 2;
      while (now() < due + 4) env.wait_cycles(1);
      update_stale();
    endtask

    task power_stale();
      wait_stale();
    endtask

    task drive_temp(int d, int value, int status = 0);
      int used, reason;
      longint t;
      update_stale();
      t = now();
      strobe_temp(d, value, status);
      reason = temp[d].check(t, value, status, used);
      if (reason >= 0) begin
        mon.add(tq_stats_monitor::C_TT + reason, t + 2);
        mon.expect_cause(INT_TELEM_REJECT, t + 4);
      end
      if (reason inside {-1, REJ_SLEW}) begin
        int y = dimm[d].filter(used, temp[d].restart);
        if (temp[d].healthy) set_step(d, tq_stats_dimm::next_step(dimm[d].step, y, therm_up, hyst), t + 7);
      end
      if (!temp[d].healthy) set_step(d, safe_step, t + 3);
      env.wait_cycles(16);
    endtask

    function void set_step(int d, int k, longint c);
      if (k == dimm[d].step) return;
      dimm[d].step = k;
      mon.expect_log(4, d, k, c);
      mon.expect_cause(INT_THERM_STEP, c + 2);
    endfunction

    // Both steps go to SAFE_STEP in the second cycle after reset
    function void after_reset();
      power.reset();
      src = SRC_NONE;
      foreach (temp[d]) begin
        temp[d].reset();
        dimm[d].reset();
        set_step(d, safe_step, env.release_cycle + 1);
      end
    endfunction

    // A pulse of len cycles at the pin, sampled by exactly len edges
    task emergency_pulse(int len);
      longint rise, fall;
      pwr_vif.emergency = 1'b1;
      rise = now();
      env.wait_cycles(len);
      pwr_vif.emergency = 1'b0;
      fall = now();
      if (len >= filter_len) begin
        mon.add(tq_stats_monitor::C_EMERGENCY, rise + filter_len + 2);
        mon.expect_log(3, 0, 1, rise + filter_len + 2);
        mon.expect_log(3, 0, 0, fall + filter_len + 2);
        mon.expect_cause(INT_EMERGENCY, rise + filter_len + 4);
      end
      env.wait_cycles(filter_len + 6);
    endtask

    // Pulses longer than a round-robin turn, so no emergency event is lost before the log is full
    task pulse_train(int n);
      for (int i = 0; i < n; i++) begin
        emergency_pulse(ROUND_ROBIN + 4);
        env.wait_cycles(ROUND_ROBIN);
      end
    endtask

    // RESET
    // The monitor, the register model and the telemetry models follow a reset of the block
    function void follow_reset();
      mon.release_cycle = env.release_cycle;
      regs.reset();
      after_reset();
    endfunction

    task reset_and_follow(int len);
      reset_block(len);
      follow_reset();
    endtask

    // EVENT LOG
    task read_log(output tq_log_entry_t entries[$], output int count, output bit overflow);
      bit [31:0] data, lo, hi;
      longint a, status_cycle;
      entries.delete();
      stats_read(REG_LOG_STATUS, data, status_cycle);
      count = data[6:0];
      overflow = data[8];
      if (count > 64) fail($sformatf("LOG_STATUS.COUNT reads %0d", count));
      for (int i = 0; i < count && i < 64; i++) begin
        stats_write(REG_LOG_INDEX, i, a);
        stats_read(REG_LOG_DATA_LO, lo, a);
        stats_read(REG_LOG_DATA_HI, hi, a);
        entries.push_back(log_entry(lo, hi));
      end
      // events can arrive during the read-out, so the index past COUNT is judged on a second read
      log_cutoff = status_cycle;
      if (count < 64) begin
        stats_write(REG_LOG_INDEX, count, a);
        stats_read(REG_LOG_DATA_LO, lo, a);
        stats_read(REG_LOG_DATA_HI, hi, a);
        stats_read(REG_LOG_STATUS, data, a);
        if (data[6:0] == count && (lo !== 0 || hi !== 0))
          fail($sformatf("log index %0d past COUNT reads %h_%h", count, hi, lo));
      end
    endtask

    task clear_log();
      longint a;
      bit [31:0] data;
      stats_write(REG_LOG_STATUS, $urandom() | 1, a, 4'(1 << $urandom_range(3)));
      stats_read(REG_LOG_STATUS, data, a);
      if (data[8:0] !== 0) fail($sformatf("LOG_STATUS reads %h after a write emptied it", data));
      mon.log_expected.delete();
    endtask

    // Every source's values in order, one time per cycle, and a bounded delay from each event.
    // An entry is matched to the first expected event of its code and argument with its value
    // (with lossy set, OVERFLOW read 1, also one that fits its time), and the earlier events of the
    // same source are then lost. Two PHY lanes can log forced passes of one rank in the same cycle,
    // in either order, so the source of a forced pass is its lane.
    function longint lag_of(tq_log_entry_t e, tq_log_event_t x);
      // The time is that of the offer the gate decides, in C2 two cycles after it was made. Times
      // just after a reset can be those of offers made in reset, below zero.
      return longint'(signed'(e.time_value)) / 8 + 2 + mon.release_cycle - x.cycle;
    endfunction

    function void compare_log(tq_log_entry_t entries[$], bit lossy = 0);
      int matched[int];
      int lag_min = 1000, lag_max = -1000;
      bit [31:0] last_time = 0;
      tq_log_event_t exp[$] = mon.log_expected;
      int lost = 0, inversions = 0;
      foreach (entries[i]) begin
        int found = -1;
        longint lag;
        if (entries[i].time_value % 8 != 0) fail($sformatf("log entry %0d time %0d is not slot 0", i, entries[i].time_value));
        // round-robin writing can put a pending event behind a newer one, by at most one turn
        if (i > 0 && signed'(entries[i].time_value) < signed'(last_time)) begin
          inversions++;
          if (signed'(last_time) - signed'(entries[i].time_value) > 8 * ROUND_ROBIN)
            fail($sformatf("log entry %0d time %0d is %0d clocks before an earlier entry", i, signed'(entries[i].time_value),
                           signed'(last_time) - signed'(entries[i].time_value)));
        end
        if (i == 0 || signed'(entries[i].time_value) > signed'(last_time)) last_time = entries[i].time_value;
        foreach (exp[k])
          if (exp[k].code == entries[i].code && exp[k].arg == entries[i].arg && exp[k].value == entries[i].value &&
              (!lossy || lag_of(entries[i], exp[k]) inside {[-2:4]})) begin
            found = k;
            break;
          end
        if (found < 0 && !lossy)
          foreach (exp[k])
            if (exp[k].code == entries[i].code && exp[k].arg == entries[i].arg) begin
              found = k;
              break;
            end
        if (found < 0) begin
          fail($sformatf("log entry %0d code=%0d arg=%0d value=%0d time=%0d was not expected", i, entries[i].code,
                         entries[i].arg, entries[i].value, entries[i].time_value));
          // the events of its code and argument and the entries around it, for the diagnosis
          foreach (mon.log_expected[k])
            if (mon.log_expected[k].code == entries[i].code && mon.log_expected[k].arg == entries[i].arg)
              $display("INFO %s   expected code=%0d arg=%0d value=%0d cycle=%0d lag=%0d", name, entries[i].code,
                       entries[i].arg, mon.log_expected[k].value, mon.log_expected[k].cycle,
                       lag_of(entries[i], mon.log_expected[k]));
          for (int j = (i > 8) ? i - 8 : 0; j < entries.size() && j <= i + 4; j++)
            $display("INFO %s   entry %0d code=%0d arg=%0d value=%0d time=%0d", name, j, entries[j].code,
                     entries[j].arg, entries[j].value, entries[j].time_value);
          continue;
        end
        if (exp[found].value != entries[i].value)
          fail($sformatf("log entry %0d code=%0d arg=%0d: value %0d, expected %0d", i, entries[i].code,
                         entries[i].arg, entries[i].value, exp[found].value));
        lag = lag_of(entries[i], exp[found]);
        if (lag < lag_min) lag_min = int'(lag);
        if (lag > lag_max) lag_max = int'(lag);
        if (lag < 0 || lag > 4)
          fail($sformatf("log entry %0d code=%0d arg=%0d time=%0d: event in cycle %0d, time gives cycle %0d", i,
                         entries[i].code, entries[i].arg, entries[i].time_value, exp[found].cycle,
                         exp[found].cycle + lag));
        matched[entries[i].code]++;
        for (int k = found - 1; k >= 0; k--)
          if (exp[k].source == exp[found].source) begin
            exp.delete(k);
            found--;
            lost++;
          end
        exp.delete(found);
      end
      foreach (matched[c]) $display("MEASURED %s seed=%0d log_code=%0d entries=%0d", name, seed, c, matched[c]);
      $display("MEASURED %s seed=%0d log_entries=%0d lost_before_last_entry=%0d time_inversions=%0d lag_from_event_cycles=%0d..%0d",
               name, seed, entries.size(), lost, inversions, lag_min, lag_max);
      if (!lossy && lost > 0) fail($sformatf("%0d expected events are missing before the last entry", lost));
      foreach (exp[k])
        if (!lossy && exp[k].cycle + 4 < log_cutoff) begin
          fail($sformatf("expected event code=%0d arg=%0d value=%0d of cycle %0d is missing from the log", exp[k].code,
                         exp[k].arg, exp[k].value, exp[k].cycle));
          break;
        end
    endfunction

    // Without the power cap the credit is not in force and reads zero, whatever passes, and the
    // budget stays at full scale
    task check_credit_idle();
      bit [31:0] status, level, budget;
      longint a;
      reg_read(REG_STATUS, status);
      stats_read(REG_CREDIT_LEVEL, level, a);
      stats_read(REG_LOOP_BUDGET, budget, a);
      $display("MEASURED %s seed=%0d status=%h credit_level=%0d loop_budget=%0d", name, seed, status, level, budget);
      if (status[tq_reg_model::STATUS_IN_FORCE] !== 1'b0) fail($sformatf("STATUS reads %h without the power cap", status));
      if (level !== 0) fail($sformatf("CREDIT_LEVEL reads %0d without the power cap", signed'(level)));
      if (budget !== 32'hFFFF) fail($sformatf("LOOP_BUDGET reads %h without the power cap", budget));
    endtask

    // Registers of rank slots with no rank in this build read zero and ignore writes: the
    // WITHHELD counters under traffic, and the rank limits with their clamp flags
    task check_absent_ranks();
      bit [31:0] data;
      longint a;
      int seen = 0;
      for (int i = tq_stats_monitor::C_WITHHELD; i < tq_stats_monitor::C_PT; i++)
        if (tq_stats_monitor::absent(i)) begin
          load_counter(i, $urandom() | 1);
          check_counter(i, data);
          seen++;
        end
      for (int slot = 0; slot < 8; slot++)
        if (tq_reg_model::absent(REG_RANK_ACT_LIMIT0 + 12'(4 * slot))) begin
          reg_write(REG_RANK_ACT_LIMIT0 + 12'(4 * slot), 0);
          reg_read(REG_RANK_ACT_LIMIT0 + 12'(4 * slot), data);
          if (data !== 0) fail($sformatf("RANK_ACT_LIMIT%0d of an absent rank reads %h after a write", slot, data));
          seen++;
        end
      if (seen > 0) begin
        commit();
        reg_read(REG_CLAMP_FLAGS0, data);
        if ((64'(data) & tq_reg_model::absent_flags()) != 0)
          fail($sformatf("CLAMP_FLAGS0 reads %h, with flags of absent ranks set", data));
        for (int slot = 0; slot < 8; slot++)
          if (tq_reg_model::absent(REG_RANK_ACT_LIMIT0 + ACTIVE_OFFSET + 12'(4 * slot))) begin
            reg_read(REG_RANK_ACT_LIMIT0 + ACTIVE_OFFSET + 12'(4 * slot), data);
            if (data !== 0) fail($sformatf("active RANK_ACT_LIMIT%0d of an absent rank reads %h", slot, data));
          end
      end
      if (seen != 4 * tq_reg_model::num_absent())
        fail($sformatf("%0d registers of absent ranks found, expected %0d", seen, 4 * tq_reg_model::num_absent()));
      $display("INFO %s seed=%0d absent_rank_registers_checked=%0d", name, seed, seen);
    endtask

    function void finish_checks();
      errors += mon.errors;
      $display("INFO %s seed=%0d decisions=%0d port_leaveouts=%0d statistics_accesses=%0d", name, seed,
               mon.decisions, mon.port_leaveouts, stats_accesses);
      if (mon.decisions == 0) fail("no gate decision was recorded");
    endfunction
  endclass

  // STATS_COUNTERS: every gate counter against the outcomes, reads during traffic and after
  class test_stats_counters extends tq_stats_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      bit [31:0] seen;
      int hit = 0;
      start();
      throttle_setup(16 * $urandom_range(6, 3));
      env.start_traffic();
      repeat (150) begin
        env.wait_cycles($urandom_range(60, 10));
        check_counter($urandom_range(tq_stats_monitor::C_PT - 1), seen);
      end
      env.drain_traffic(4);
      check_all_counters();
      print_counters();
      for (int i = tq_stats_monitor::C_WITHHELD; i < tq_stats_monitor::C_PT; i++) hit += mon.total[i] != 0;
      $display("MEASURED %s seed=%0d withheld_counters_hit=%0d of %0d", name, seed, hit, NUM_KINDS * NUM_RANKS_TOTAL);
      if (mon.total[tq_stats_monitor::C_THROTTLED] == 0) fail("no throttle leave-out was produced");
      if (mon.total[tq_stats_monitor::C_FORCED] == 0) fail("no pass was forced");
      if (mon.total[tq_stats_monitor::C_UNRECOGNIZED] == 0) fail("no reserved command passed");
      for (int k = 0; k < NUM_KINDS; k++) begin
        int first = tq_stats_monitor::C_WITHHELD + tq_stats_monitor::WITHHELD_PER_KIND * k;
        longint n = 0;
        for (int i = 0; i < tq_stats_monitor::WITHHELD_PER_KIND; i++) n += mon.total[first + i];
        if (n == 0) fail($sformatf("no leave-out of kind %0d", k));
      end
      finish_checks();
    endtask
  endclass

  // STATS_ACCESS: reads and writes in the cycle of an increment and the cycle before it
  class test_stats_access extends tq_stats_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      cfg.p_unknown = 80;
    endfunction

    virtual task body();
      int read_at = 0, read_before = 0, write_at = 0, write_after = 0;
      int targets[3] = '{tq_stats_monitor::C_UNRECOGNIZED, tq_stats_monitor::C_THROTTLED, tq_stats_monitor::C_FORCED};
      bit [31:0] data;
      longint a;
      start();
      throttle_setup(64);
      env.start_traffic();
      env.wait_cycles(200);
      repeat (300) begin
        int i = targets[$urandom_range(2)];
        if ($urandom_range(1)) begin
          bit [31:0] seen;
          check_counter(i, seen);
          read_at += events_at_a != 0;
          read_before += events_after_a != 0;
        end else begin
          bit [31:0] value = $urandom_range(1) ? $urandom() : $urandom_range(1000);
          bit [31:0] seen;
          load_counter(i, value, $urandom_range(3) == 0 ? 4'($urandom()) : 4'hF);
          write_after += events_after_a != 0;
          write_at += events_at_a != 0;
          check_counter(i, seen);
        end
        env.wait_cycles($urandom_range(3));
      end

      // refused accesses change nothing
      stats_write(REG_UNRECOGNIZED, 32'h1234, a, 4'hF, 3'b000, 1'b1);
      stats_write(REG_EST_POWER, 32'h1234, a, 4'hF, 3'b001, 1'b1);
      stats_write(REG_LOOP_BUDGET, 32'h1234, a, 4'hF, 3'b001, 1'b1);
      stats_write(REG_CREDIT_LEVEL, 32'h1234, a, 4'hF, 3'b001, 1'b1);
      stats_read(12'h814, data, a, 1'b1);
      if (data !== 0) fail($sformatf("read of the unlisted 0x814 returned %h", data));
      stats_write(12'h814, 32'hFFFF_FFFF, a, 4'hF, 3'b001, 1'b1);
      check_credit_idle();
      check_absent_ranks();
      env.drain_traffic(4);
      check_all_counters();

      $display("MEASURED %s seed=%0d reads_with_increment_in_cycle_a=%0d reads_with_increment_in_a+1=%0d writes_with_increment_in_a+1=%0d writes_with_increment_in_a=%0d",
               name, seed, read_at, read_before, write_after, write_at);
      if (read_at == 0 || read_before == 0 || write_after == 0 || write_at == 0)
        fail("a read or write never met an increment in the cycles around its access");
      finish_checks();
    endtask
  endclass

  // STATS_WRAP: every counter loaded just below 2^32 wraps to a small value
  class test_stats_wrap extends tq_stats_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      bit [31:0] seen;
      longint first_wrap;
      int wrapped = 0, fast = 0;
      start();
      throttle_setup(64);

      // gate counters under traffic
      irq_setup(INT_COUNTER_WRAP);
      for (int i = 0; i < tq_stats_monitor::C_FALLBACK; i++) load_counter(i, 32'hFFFF_FFFF - $urandom_range(3));
      for (int i = tq_stats_monitor::C_WITHHELD; i < tq_stats_monitor::C_PT; i++)
        load_counter(i, 32'hFFFF_FFFF - $urandom_range(2));
      first_wrap = -1;
      env.start_traffic();
      env.wait_cycles(3000);
      env.drain_traffic(4);
      check_all_counters();
      for (int i = 0; i < tq_stats_monitor::NUM_COUNTERS; i++)
        if (mon.wraps[i].size() > 0) begin
          wrapped++;
          if (first_wrap < 0 || mon.wraps[i][0] < first_wrap) first_wrap = mon.wraps[i][0];
        end
      $display("MEASURED %s seed=%0d gate_counters_wrapped=%0d", name, seed, wrapped);
      if (mon.wraps[tq_stats_monitor::C_THROTTLED].size() == 0 || mon.wraps[tq_stats_monitor::C_FORCED].size() == 0 ||
          mon.wraps[tq_stats_monitor::C_UNRECOGNIZED].size() == 0)
        fail("THROTTLED_CYCLES, FORCED_PASSES or UNRECOGNIZED did not wrap");
      if (wrapped < 8) fail($sformatf("only %0d counters wrapped", wrapped));
      if (first_wrap >= 0) begin
        mon.expect_cause(INT_COUNTER_WRAP, first_wrap + 3);
        irq_check(INT_COUNTER_WRAP, "COUNTER_WRAP");
      end

      // telemetry and event counters, one event each
      irq_setup(INT_COUNTER_WRAP);
      for (int i = tq_stats_monitor::C_FALLBACK; i < tq_stats_monitor::C_WITHHELD; i++) load_counter(i, 32'hFFFF_FFFF);
      for (int i = tq_stats_monitor::C_PT; i < tq_stats_monitor::C_TENANT; i++) load_counter(i, 32'hFFFF_FFFF);
      reg_write(REG_PT_STATUS_MASK, 16'h0001);
      reg_write(REG_TT_STATUS_MASK, 16'h0001);
      reg_write(REG_PT_TIMING, {8'd3, 16'd200});
      reg_write(REG_TT_TIMING, {8'd3, 16'd200});
      commit();
      mon.irq_rises.delete();
      set_masks(1, 3, 200);
      telemetry_reasons();
      emergency_pulse(filter_len + 2);
      env.wait_cycles(20);
      check_all_counters();
      wrapped = 0;
      first_wrap = -1;
      for (int i = tq_stats_monitor::C_FALLBACK; i < tq_stats_monitor::C_TENANT; i++) begin
        if (i >= tq_stats_monitor::C_WITHHELD && i < tq_stats_monitor::C_PT) continue;
        if (mon.wraps[i].size() == 0) fail($sformatf("%s did not wrap", tq_stats_monitor::counter_name(i)));
        else begin
          wrapped++;
          if (first_wrap < 0 || mon.wraps[i][0] < first_wrap) first_wrap = mon.wraps[i][0];
        end
      end
      $display("MEASURED %s seed=%0d event_counters_wrapped=%0d of 12", name, seed, wrapped);
      if (mon.cause_at[INT_COUNTER_WRAP].size() == 0 && first_wrap >= 0) begin
        mon.cause_at[INT_COUNTER_WRAP].push_back(first_wrap + 3);
        irq_check(INT_COUNTER_WRAP, "COUNTER_WRAP_TELEMETRY", 0);
      end
      finish_checks();
    endtask

    function void set_masks(int mask, int stuck, int stale);
      power.mask = mask;
      power.stuck = stuck;
      power.stale = stale;
      foreach (temp[d]) begin
        temp[d].mask = mask;
        temp[d].stuck = stuck;
        temp[d].stale = stale;
      end
    endfunction

    // Good run to telemetry, then one rejection of every reason, a fallback and stale time-outs
    task telemetry_reasons();
      for (int i = 0; i < 8; i++) begin
        drive_power(10000 + 100 * i);
        env.wait_cycles(8);
      end
      drive_power(12000, 1);
      drive_power(65000);
      drive_power(20000);
      drive_power(20000);
      drive_power(20000);
      drive_power(20000, 1);
      drive_power(20000, 1);
      drive_power(20000, 1);
      power_stale();
      for (int d = 0; d < NUM_DIMMS; d++) begin
        drive_temp(d, 400);
        drive_temp(d, 400, 1);
        drive_temp(d, 'h900);
        drive_temp(d, 600);
        drive_temp(d, 600);
        drive_temp(d, 600);
      end
      wait_stale();
    endtask

  endclass

  // STATS_TELEM: rejection counts by reason, fallbacks and emergencies, with their log entries
  class test_stats_telem extends tq_stats_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      tq_log_entry_t entries[$];
      int count, stale = 300;
      bit overflow;
      start();
      reset_and_follow($urandom_range(6, 2));
      env.wait_cycles(40);
      base_setup();
      filter_len = $urandom_range(4, 1);
      reg_write(REG_EMER_CFG, filter_len - 1);
      reg_write(REG_PT_STATUS_MASK, 16'h8001);
      reg_write(REG_TT_STATUS_MASK, 16'h8001);
      reg_write(REG_PT_RANGE, {16'd50000, 16'd1000});
      reg_write(REG_PT_SLEW, 2000);
      reg_write(REG_PT_TIMING, {8'd5, 16'(stale)});
      reg_write(REG_TT_TIMING, {8'd5, 16'(stale)});
      reg_write(REG_TT_SLEW, 'h100);
      commit();
      power.mask = 'h8001;
      power.min = 1000;
      power.max = 50000;
      power.slew = 2000;
      power.stale = stale;
      power.stuck = 5;
      foreach (temp[d]) begin
        temp[d].mask = 'h8001;
        temp[d].stale = stale;
        temp[d].stuck = 5;
        temp[d].slew = 'h100;
      end
      env.wait_cycles(20);

      // random power and temperature samples
      repeat (3) begin
        repeat ($urandom_range(40, 20)) begin
          int kind = $urandom_range(9);
          int value = 20000 + $urandom_range(3000) - 1500;
          if (kind == 0) drive_power(value, 16'h8000);
          else if (kind == 1) drive_power($urandom_range(1) ? 500 : 55000);
          else if (kind == 2) drive_power(power.ref_valid ? power.ref_value + 2500 : value);
          else if (kind == 3) repeat (5) drive_power(21000);
          else drive_power(value);
          env.wait_cycles($urandom_range(30, 2));
        end
        power_stale();
        for (int i = 0; i < 20; i++) begin
          int d = $urandom_range(1);
          int kind = $urandom_range(7);
          int value = kind == 1 ? ($urandom_range(1) ? -800 : 'h900) : 'h560 + $urandom_range('h100);
          drive_temp(d, value, kind == 0 ? 1 : 0);
        end
        repeat ($urandom_range(4, 1)) emergency_pulse($urandom_range(filter_len + 4, 1));
      end
      wait_stale();
      env.wait_cycles(30);
      check_all_counters();
      print_counters();
      for (int j = 0; j < NUM_REJECT; j++)
        if (mon.total[tq_stats_monitor::C_PT + j] == 0)
          fail($sformatf("no power sample was rejected for reason %0d", j));
      if (mon.total[tq_stats_monitor::C_FALLBACK] == 0) fail("no fallback was produced");
      read_log(entries, count, overflow);
      compare_log(entries, overflow);
      finish_checks();
    endtask
  endclass

  // STATS_LOG: entries after a reset, commit, forced passes, overflow at 64 and emptying
  class test_stats_log extends tq_stats_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      tq_log_entry_t entries[$];
      int count, urgent = 0, same = 0;
      bit overflow, one_cycle = 1'b1;
      bit [31:0] data, first_time;
      longint a;
      start();

      // every rank urgent at once after a reset, both steps at SAFE_STEP
      reset_and_follow($urandom_range(8, 2));
      env.wait_cycles(60);
      read_log(entries, count, overflow);
      foreach (entries[i])
        if (entries[i].code == 5) begin
          if (urgent == 0) first_time = entries[i].time_value;
          urgent++;
          same += entries[i].time_value == first_time;
        end
      foreach (mon.urgent_rises[i]) one_cycle &= mon.urgent_rises[i] == mon.urgent_rises[0];
      $display("MEASURED %s seed=%0d urgent_entries=%0d with_one_time=%0d urgent_rises_in_one_cycle=%0d", name, seed,
               urgent, same, one_cycle);
      if (mon.urgent_rises.size() != NUM_RANKS_TOTAL)
        fail($sformatf("%0d urgent flags rose after the reset, expected every rank", mon.urgent_rises.size()));
      if (one_cycle && same != urgent) fail($sformatf("only %0d of %0d urgent entries of one cycle carry its time", same, urgent));
      compare_log(entries);

      // a write with no strobe keeps the log
      stats_write(REG_LOG_STATUS, 32'hFFFF_FFFF, a, 4'h0);
      stats_read(REG_LOG_STATUS, data, a);
      if (data[6:0] != count) fail($sformatf("a write with no strobe changed LOG_STATUS.COUNT from %0d to %0d", count, data[6:0]));

      // commit and forced passes
      clear_log();
      throttle_setup(64);
      env.start_traffic();
      env.wait_cycles(400);
      env.drain_traffic(4);
      env.wait_cycles(20);
      read_log(entries, count, overflow);
      compare_log(entries, overflow);

      // overflow with emergency pulses
      clear_log();
      irq_setup(INT_LOG_OVERFLOW);
      pulse_train(40);
      read_log(entries, count, overflow);
      if (count != 64 || !overflow) fail($sformatf("after 80 events the log reads COUNT=%0d OVERFLOW=%0d", count, overflow));
      compare_log(entries, 1);
      if (mon.irq_rises.size() == 0) fail("LOG_OVERFLOW did not raise irq_o");
      else if (mon.log_expected.size() > 64) begin
        // the 65th event is the rise of pulse 33
        longint lost = mon.log_expected[64].cycle;
        $display("MEASURED %s seed=%0d irq=LOG_OVERFLOW lost_event_cycle=%0d seen_cycle=%0d", name, seed, lost,
                 mon.irq_rises[0]);
        // the lost event can wait up to a round-robin turn behind others before its write finds
        // the log full
        if (mon.irq_rises[0] < lost || mon.irq_rises[0] > lost + ROUND_ROBIN + 2)
          fail($sformatf("LOG_OVERFLOW irq in cycle %0d, the first lost event arrived in cycle %0d", mon.irq_rises[0], lost));
      end
      reg_read(REG_INT_STATUS, data);
      if (data[INT_LOG_OVERFLOW] !== 1'b1) fail("INT_STATUS.LOG_OVERFLOW not set");
      reg_write(REG_INT_STATUS, 1 << INT_LOG_OVERFLOW);
      clear_log();
      read_log(entries, count, overflow);
      if (count != 0) fail($sformatf("the log holds %0d entries after it was emptied", count));
      finish_checks();
    endtask
  endclass

  // STATS_IRQ: every statistics cause from its source, at irq_o, cleared by W1C
  class test_stats_irq extends tq_stats_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      start();

      // REF_URGENT after a reset; the reset clears INT_ENABLE, so it is written again in the first
      // cycle after reset, before the urgent flags rise
      irq_setup(INT_REF_URGENT);
      begin
        reset_for($urandom_range(6, 2));
        regs.reset();
        reg_write(REG_INT_ENABLE, 1 << INT_REF_URGENT);
        mon.release_cycle = env.release_cycle;
        after_reset();
        mon.irq_rises.delete();
      end
      irq_check(INT_REF_URGENT, "REF_URGENT");

      base_setup();
      reg_write(REG_PT_STATUS_MASK, 16'h0001);
      reg_write(REG_TT_STATUS_MASK, 16'h0001);
      commit();
      power.mask = 1;
      foreach (temp[d]) temp[d].mask = 1;

      // THERM_STEP after the same reset, then from samples
      irq_setup(INT_THERM_STEP);
      // above TEMP_HIGH, so the refresh interval stays halved as with no source
      for (int i = 0; i < 8; i++) drive_temp(0, 'h5A0);
      irq_check(INT_THERM_STEP, "THERM_STEP");

      irq_setup(INT_TELEM_REJECT);
      drive_power(10000, 1);
      irq_check(INT_TELEM_REJECT, "TELEM_REJECT");

      irq_setup(INT_FALLBACK);
      for (int i = 0; i < 8; i++) drive_power(10000 + 10 * i);
      for (int i = 0; i < 4; i++) drive_power(10000, 1);
      irq_check(INT_FALLBACK, "FALLBACK");

      irq_setup(INT_EMERGENCY);
      emergency_pulse(filter_len + $urandom_range(3));
      irq_check(INT_EMERGENCY, "EMERGENCY");

      irq_setup(INT_STARVE);
      throttle_setup(16);
      irq_setup(INT_STARVE);
      env.start_traffic();
      while (mon.cause_at[INT_STARVE].size() == 0 && !env.stop) env.wait_cycles(1);
      irq_check(INT_STARVE, "STARVE");
      env.drain_traffic(4);

      irq_setup(INT_COUNTER_WRAP);
      load_counter(tq_stats_monitor::C_EMERGENCY, 32'hFFFF_FFFF);
      emergency_pulse(filter_len + 1);
      void'(mon.value_at(tq_stats_monitor::C_EMERGENCY, now()));
      if (mon.wraps[tq_stats_monitor::C_EMERGENCY].size() == 0) fail("EMERGENCY_EVENTS did not wrap");
      else mon.expect_cause(INT_COUNTER_WRAP, mon.wraps[tq_stats_monitor::C_EMERGENCY][0] + 3);
      irq_check(INT_COUNTER_WRAP, "COUNTER_WRAP", 0);

      clear_log();
      irq_setup(INT_LOG_OVERFLOW);
      pulse_train(33);
      if (mon.log_expected.size() > 64) mon.expect_cause(INT_LOG_OVERFLOW, mon.log_expected[64].cycle + 2);
      irq_check(INT_LOG_OVERFLOW, "LOG_OVERFLOW", 0);
      clear_log();

      // a set cause with its enable clear leaves irq_o low
      reg_write(REG_INT_ENABLE, 0);
      emergency_pulse(filter_len + 1);
      env.wait_cycles(8);
      if (vif.irq !== 1'b0) fail("irq_o high with INT_ENABLE clear");
      reg_write(REG_INT_STATUS, ALL_CAUSES);
      finish_checks();
    endtask
  endclass

  // STATS_RESET: a reset in the middle of counting, then an access in the first cycle after it
  class test_stats_reset extends tq_stats_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      bit [31:0] data;
      longint a;
      int nonzero = 0;
      start();
      for (int round = 0; round < 2; round++) begin
        int len = $urandom_range(10, 1);
        throttle_setup(64);
        env.start_traffic();
        env.wait_cycles($urandom_range(2000, 800));
        for (int i = 0; i < tq_stats_monitor::C_FALLBACK; i++) nonzero += mon.value_at(i, now() - 2) != 0;

        // the read starts its setup phase in the first cycle with rst_n high
        reset_for(len);
        stats_read(REG_THROTTLED_CYCLES, data, a);
        if (a != env.release_cycle + 1) fail($sformatf("the first access cycle was %0d, reset released in cycle %0d", a, env.release_cycle));
        if (data !== 0) fail($sformatf("THROTTLED_CYCLES reads %0d in the first access after reset", data));
        follow_reset();
        check_all_counters();
        env.drain_traffic(4);
        check_all_counters();
      end
      $display("MEASURED %s seed=%0d counters_nonzero_before_reset=%0d", name, seed, nonzero);
      if (nonzero == 0) fail("no counter had counted before the reset");
      finish_checks();
    endtask
  endclass

  // STATS_TENANT: TENANT_WITHHELD, TENANT_SUM and TENANT_AT_LIMIT under the tenant budget, the
  // TENANT_LIMIT cause with its enables clear and set, and event-log code 9
  class test_stats_tenant extends tq_stats_test;
    longint cleared[NUM_TENANTS];  // cycle at whose end the last W1C of each flag acted
    int flag_reads, flag_unsure, sum_reads;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    // TENANT_AT_LIMIT read in access cycle a: a flag that rose by cycle a - 1 reads 1 unless a
    // W1C acted after it. A flag that rose within a cycle of the read or of the clear may read
    // either way and is left out.
    task check_flags();
      bit [31:0] seen, sure = 0, unsure = 0;
      longint a;
      stats_read(REG_TENANT_AT_LIMIT, seen, a);
      for (int u = 0; u < NUM_TENANTS; u++)
        foreach (mon.flag_at[u][i]) begin
          longint f = mon.flag_at[u][i];
          if (f < cleared[u]) continue;
          if (f <= cleared[u] + 1 || f >= a - 1) unsure[u] = 1'b1;
          else sure[u] = 1'b1;
        end
      unsure &= ~sure;
      flag_reads++;
      flag_unsure += $countones(unsure);
      if ((seen & ~unsure) !== sure)
        fail($sformatf("TENANT_AT_LIMIT read in access cycle %0d: %02h, expected %02h (bits %02h either way)", a, seen, sure,
                       unsure));
    endtask

    task clear_flags(bit [7:0] mask);
      longint a;
      stats_write(REG_TENANT_AT_LIMIT, 32'(mask), a);
      for (int u = 0; u < NUM_TENANTS; u++) if (mask[u]) cleared[u] = a + 1;
    endtask

    task check_sum(int u);
      bit [31:0] seen;
      longint a;
      stats_read(REG_TENANT_SUM0 + 12'(4 * u), seen, a);
      sum_reads++;
      if (!mon.tenant_sum.exists(a)) fail($sformatf("no window sum kept for access cycle %0d", a));
      else if (seen !== 32'(mon.tenant_sum[a][u]))
        fail($sformatf("TENANT_SUM%0d read in access cycle %0d: %0d, expected %0d", u, a, seen, mon.tenant_sum[a][u]));
    endtask

    // The cause cleared with its source running: it is cleared again until irq_o is low after the
    // clear, and only the events still to come are kept, so irq_check sees the first rise after it
    task quiet_cause(int cause);
      irq_setup(cause);
      for (int tries = 0; tries < 50; tries++) begin
        reg_write(REG_INT_STATUS, 1 << cause);
        env.wait_cycles(4);
        if (vif.irq === 1'b0) begin
          while (mon.cause_at[cause].size() > 0 && mon.cause_at[cause][0] <= now()) void'(mon.cause_at[cause].pop_front());
          mon.irq_rises.delete();
          return;
        end
      end
      fail("irq_o never went low after the cause was cleared");
    endtask

    task set_enables(bit [7:0] bits);
      reg_write(REG_TENANT_INT_ENABLE, 32'(bits));
      mon.tenant_enable = bits;
    endtask

    // Registers and bits of tenants this build does not have read zero and ignore writes
    task check_absent_tenants();
      bit [31:0] data;
      longint a;
      for (int u = NUM_TENANTS; u < MAX_TENANTS; u++) begin
        stats_read(REG_TENANT_SUM0 + 12'(4 * u), data, a);
        if (data !== 0) fail($sformatf("TENANT_SUM%0d of an absent tenant reads %0d", u, data));
        load_counter(tq_stats_monitor::C_TENANT + u, 32'h1234);
        check_counter(tq_stats_monitor::C_TENANT + u, data);
        reg_write(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), 32'h55);
        reg_read(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), data);
        if (data !== 0) fail($sformatf("TENANT_ACT_LIMIT%0d of an absent tenant reads %0d after a write", u, data));
      end
      reg_write(REG_TENANT_INT_ENABLE, 32'hFF);
      reg_read(REG_TENANT_INT_ENABLE, data);
      if (data !== 32'((1 << NUM_TENANTS) - 1))
        fail($sformatf("TENANT_INT_ENABLE reads %02h after writing every bit", data));
      set_enables(8'h0);
    endtask

    virtual task body();
      tq_log_entry_t entries[$];
      bit [31:0] data, seen;
      bit [7:0] enable;
      int count, code9 = 0, limit[4], tightest = 0;
      bit overflow;
      longint withheld = 0, waited = 0;
      start();
      env.wait_cycles(60);
      clear_log();
      foreach (cleared[u]) cleared[u] = -1;
      base_setup();
      reg_write(REG_TENANT_MAP0, 32'h3210_3210);
      reg_write(REG_TENANT_MAP0 + 12'd4, 32'h3210_3210);
      foreach (limit[u]) begin
        limit[u] = $urandom_range(48, 16);
        if (limit[u] < limit[tightest]) tightest = u;
      end
      for (int u = 0; u < MAX_TENANTS; u++) reg_write(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), u < 4 ? limit[u] : 1024);
      for (int i = 0; i < 8; i++) reg_write(REG_RANK_ACT_LIMIT0 + 12'(4 * i), $urandom_range(32, 16));
      reg_write(REG_MIN_SHARE, 1);
      reg_write(REG_MODE, (1 << MODE_BUDGET) | (1 << MODE_TENANT));
      commit();

      // every enable clear: the flags rise and the cause stays clear
      irq_setup(INT_TENANT_LIMIT);
      set_enables(8'h0);
      env.start_traffic();
      env.wait_cycles(1500);
      reg_read(REG_INT_STATUS, data);
      if (mon.reached == 0) fail("no tenant reached its limit");
      if (data[INT_TENANT_LIMIT] !== 1'b0) fail("INT_STATUS.TENANT_LIMIT set with every TENANT_INT_ENABLE bit clear");
      check_flags();

      // the tenant with the tightest limit among the enabled ones, so pulses come soon
      enable = 8'($urandom_range(15)) | 8'(1 << tightest);
      set_enables(enable);
      quiet_cause(INT_TENANT_LIMIT);
      while (mon.cause_at[INT_TENANT_LIMIT].size() == 0 && waited < 4000) begin
        env.wait_cycles(1);
        waited++;
      end
      irq_check(INT_TENANT_LIMIT, "TENANT_LIMIT");
      reg_read(REG_TENANT_INT_ENABLE, data);
      reg_read(REG_INT_STATUS, seen);
      $display("INFO %s seed=%0d TENANT_INT_ENABLE=%02h INT_STATUS=%04h pulses_of_enabled_tenants=%0d waited=%0d", name, seed,
               data, seen, mon.cause_at[INT_TENANT_LIMIT].size(), waited);
      if (data !== 32'(enable)) fail($sformatf("TENANT_INT_ENABLE reads %02h, written %02h", data, enable));

      repeat (200) begin
        int u = $urandom_range(NUM_TENANTS - 1);
        env.wait_cycles($urandom_range(40, 5));
        case ($urandom_range(5))
          0, 1: check_counter(tq_stats_monitor::C_TENANT + u, seen);
          2: check_sum(u);
          3: check_flags();
          4: clear_flags(8'($urandom()));
          default: load_counter(tq_stats_monitor::C_TENANT + u, $urandom_range(1) ? 32'hFFFF_FFF0 + $urandom_range(15) :
                                                                                   $urandom_range(1000));
        endcase
      end
      env.drain_traffic(4);
      check_all_counters();
      check_flags();
      clear_flags(8'hFF);
      check_flags();

      read_log(entries, count, overflow);
      compare_log(entries, overflow);
      foreach (entries[i]) code9 += entries[i].code == 9;
      if (NUM_TENANTS < MAX_TENANTS) check_absent_tenants();
      for (int u = 0; u < NUM_TENANTS; u++) withheld += mon.total[tq_stats_monitor::C_TENANT + u];
      print_counters();
      $display("MEASURED %s seed=%0d tenant_enable=%02h reached_pulses=%0d tenant_withheld=%0d log_code9_entries=%0d flag_reads=%0d flags_either_way=%0d sum_reads=%0d",
               name, seed, enable, mon.reached, withheld, code9, flag_reads, flag_unsure, sum_reads);
      if (withheld == 0) fail("no activate was withheld by its tenant budget");
      if (code9 == 0) fail("no entry of code 9 in the log");
      finish_checks();
    endtask
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_stats_counters t1;
    test_stats_access t2;
    test_stats_wrap t3;
    test_stats_telem t4;
    test_stats_log t5;
    test_stats_irq t6;
    test_stats_reset t7;
    test_stats_tenant t8;
    case (name)
      "stats_counters": begin t1 = new(name, vif, avif, seed); return t1; end
      "stats_access": begin t2 = new(name, vif, avif, seed); return t2; end
      "stats_wrap": begin t3 = new(name, vif, avif, seed); return t3; end
      "stats_telem": begin t4 = new(name, vif, avif, seed); return t4; end
      "stats_log": begin t5 = new(name, vif, avif, seed); return t5; end
      "stats_irq": begin t6 = new(name, vif, avif, seed); return t6; end
      "stats_reset": begin t7 = new(name, vif, avif, seed); return t7; end
      "stats_tenant": begin t8 = new(name, vif, avif, seed); return t8; end
      // tb_top names this package, which hands on the directed tenant tests
      default: return tq_tenant_directed_pkg::create(name, vif, avif, seed);
    endcase
  endfunction
endpackage
