package tq_loop_entry_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;
  import tq_pwr_env_pkg::*;
  import tq_pwr_test_pkg::*;

  // POWER CAP TURNED ON TOGETHER WITH ITS LIMIT
  // PWR_LIMIT and MODE bit 2 reach the active set in the same commit, so the setpoint must start
  // from the new limit and not from the limit it tracked while the cap was off.
  class test_pwr_cap_entry_limit extends test_pwr_cap;
    real limit_share = 0.8;
    int uncapped_periods = 2;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      mix = "mixed";
      cfg.p_row_hit = 40;
      cfg.p_ap = 40;
      cfg.p_write = 40;
      period = 6144;
      bucket_len = 16;
      sp_step = 500;
      corrupt = 0;
      interval_min = 64;
      interval_max = 64;
    endfunction

    virtual task body();
      longint t0;
      real p0;
      int limit, first_step, wrong = 0;

      // window, period and nothing else
      start_pwr();
      reg_write(REG_WINDOW, 32'(bucket_len));
      reg_write(REG_EST_PERIOD, 32'(period));
      reg_commit();
      starve_bound = 1024;
      env.starve_bound = starve_bound;
      start_telemetry();
      traffic(64'd10_000_000);

      // uncapped, one period to settle and two measured
      wait_cycles((uncapped_periods + 1) * period);
      p0 = pwr.dram.mean_mw(now() - uncapped_periods * period, now());
      limit = int'(limit_share * p0);
      $display("INFO %s uncapped %0.1f mW over %0d periods, limit %0d mW", name, p0, uncapped_periods, limit);

      // limit and mode in one commit
      reg_write(REG_PWR_LIMIT, 32'(limit));
      reg_write(REG_MODE, 32'h4);
      first_step = probe_steps.size();
      reg_commit();
      t0 = env.commit_cycle + 1;

      follow_step(t0);
      analyze(0, "entry", t0, limit, -1);

      // every step from the commit on starts from the new limit
      for (int i = first_step; i < probe_steps.size(); i++) begin
        if (probe_steps[i].setpoint == limit) continue;
        wrong++;
        if (wrong <= 3)
          fail($sformatf("the step finishing in cycle %0d took SP1=%0d, the committed limit is %0d",
                         probe_steps[i].cycle, probe_steps[i].setpoint, limit));
      end
      if (probe_steps.size() - first_step < 8)
        fail($sformatf("only %0d loop steps after the commit", probe_steps.size() - first_step));
      $display("MEASURED pwr_cap_entry_limit limit=%0d uncapped_mw=%0.1f settling_cycles=%0d overshoot_pct=%0.2f worst_after_settling_pct=%0.2f steps=%0d steps_off_limit=%0d first_sp1=%0d",
               limit, p0, step_settling[0], 100.0 * step_overshoot[0], 100.0 * step_worst[0],
               probe_steps.size() - first_step, wrong,
               probe_steps.size() > first_step ? probe_steps[first_step].setpoint : -1);
      finish_run(p0);
    endtask
  endclass

  // CONTROLLER STEP ACROSS THE END OF A REJOIN
  // With pooling never enabled the rejoin ends by its time-out in cycle 1281. The window and the
  // period are committed in cycle 128, so the period ends in 212 + 96k and the estimate of the
  // period ending in 1268 starts a step in 1279, which finishes after the setpoint tracking ends.
  // Cycles are numbered from 1, the first cycle after reset.
  class test_pwr_rejoin_step extends tq_pwr_test;
    int bucket_len = 6, period = 96;
    int telem_mw = 3000, base_limit = 20000;
    int budget_min = 256;
    longint commit_at = 128, rejoin_end = 1281, step_at = 1279;
    int recover_periods = 2;  // LOOP_BUDGET above BUDGET_MIN within this many periods of rejoin_end
    int wait_bound = 64;

    // A budget that left BUDGET_MIN in time has ramped past the demand of this traffic seven
    // periods after the rejoin end, so from then on the credit must hold nothing back for long
    int quiet_from = 7, quiet_to = 10;

    typedef struct {
      longint cycle;  // access cycle of the LOOP_BUDGET read
      int budget;
      int source;
    } sample_t;
    sample_t samples[$];

    typedef struct {
      longint first;
      longint last;
      bit rejoin;
    } rejoin_read_t;
    rejoin_read_t rejoin_reads[$];  // POOL_STATUS reads by their first and last cycle

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      inexact();
      credit_only = 1'b1;
      cfg.density = 2;
      cfg.p_full = 50;
      cfg.p_idle = 0;
      cfg.req_rate = 30;
      cfg.p_row_hit = 50;
      cfg.p_ap = 30;
      cfg.p_write = 30;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
      cfg.p_mode = 0;
    endfunction

    function longint cycle_no(longint env_cycle);
      return env_cycle - env.release_cycle + 1;
    endfunction

    // Period ends follow the 64-cycle buckets of reset up to the commit, then come at every end of
    // a bucket with index 15 of the new length
    function longint first_est_after(longint commit, longint from);
      longint bucket = commit / 64 - 1;
      longint left = 15 - bucket % 16;
      longint end_cycle;
      if (left == 0) left = 16;
      end_cycle = commit + left * bucket_len;
      while (end_cycle + 11 < from) end_cycle += longint'(period);
      return end_cycle + 11;
    endfunction

    virtual task body();
      longint commit, entry, predicted, quiet_start = -1, quiet_end;
      longint held_mark, held = 0, last_one = -1, first_zero = -1, left_min = -1;
      int min_before = -1;
      longint stop_at;
      bit [31:0] data;

      // telemetry held at telem_mw by a sensor that does not follow the DRAM model
      start_pwr();
      pwr.telem.sensor_tau = 1.0e12;
      pwr.telem.filt_mw = real'(telem_mw);
      pwr.telem.interval_min = 8;
      pwr.telem.interval_max = 8;
      pwr.telem.enabled = 1'b1;
      traffic(64'd10_000_000);

      // cap, window and period in the first commit after reset
      reg_write(REG_MODE, 32'h4);
      reg_write(REG_WINDOW, 32'(bucket_len));
      reg_write(REG_EST_PERIOD, 32'(period));
      reg_commit();
      commit = cycle_no(env.commit_cycle);
      entry = commit + 1;
      predicted = first_est_after(commit, step_at - longint'(period / 2));
      $display("INFO %s MODE 4 from cycle %0d, window and period committed in cycle %0d, estimate due in cycle %0d",
               name, entry, commit, predicted);
      if (commit != commit_at || predicted != step_at)
        fail($sformatf("alignment missed: window committed in cycle %0d, so the estimate near the rejoin end comes in %0d, not %0d",
                       commit, predicted, step_at));

      // LOOP_BUDGET and STATUS in turn, POOL_STATUS alone around the rejoin end
      stop_at = rejoin_end + quiet_to * period;
      quiet_end = stop_at;
      while (cycle_no(now()) < stop_at) begin
        sample_t s;
        longint from = cycle_no(now()) + 1;
        if (from > rejoin_end - 32 && from < rejoin_end + 32) begin
          reg_read(REG_POOL_STATUS, data);
          rejoin_reads.push_back('{from, cycle_no(now()), data[4]});
          continue;
        end
        s.cycle = from;
        reg_read(REG_LOOP_BUDGET, data);
        s.budget = int'(data[15:0]);
        reg_read(REG_STATUS, data);
        s.source = int'(data[3:2]);
        samples.push_back(s);
        if (quiet_start < 0 && cycle_no(now()) >= rejoin_end + quiet_from * period) begin
          quiet_start = cycle_no(now());
          env.late_from = now();
          held_mark = env.model.credit_left_total();
        end
      end
      held = env.model.credit_left_total() - held_mark;
      $display("INFO %s DRAM model mean %0.1f mW over cycles %0d..%0d", name,
               pwr.dram.mean_mw(now() - (quiet_end - quiet_start), now()), quiet_start, quiet_end);

      foreach (rejoin_reads[i]) begin
        if (rejoin_reads[i].rejoin) last_one = i;
        else if (first_zero < 0) first_zero = i;
      end
      foreach (samples[i]) begin
        if (samples[i].cycle > entry + 2 * period && samples[i].cycle < step_at) min_before = samples[i].budget;
        if (left_min < 0 && samples[i].cycle > rejoin_end && samples[i].budget > budget_min) left_min = samples[i].cycle;
      end
      foreach (samples[i])
        if (i % 8 == 0) $display("INFO %s cycle %0d LOOP_BUDGET %0d", name, samples[i].cycle, samples[i].budget);
      check_alignment(last_one, first_zero);
      check_setpoint();

      $display("MEASURED pwr_rejoin_step rejoin_end=%0d budget_before=%0d budget_left_min_cycle=%0d recovery_cycles=%0d bound=%0d",
               rejoin_end, min_before, left_min, left_min < 0 ? -1 : left_min - rejoin_end, recover_periods * period);
      if (min_before != budget_min)
        fail($sformatf("LOOP_BUDGET read %0d before the rejoin end, not BUDGET_MIN %0d, so the case does not start from the floor",
                       min_before, budget_min));
      if (left_min < 0 || left_min > rejoin_end + recover_periods * period)
        fail($sformatf("LOOP_BUDGET still at BUDGET_MIN %0d cycles after the rejoin end (first read above it in cycle %0d)",
                       recover_periods * period, left_min));

      $display("MEASURED pwr_rejoin_step quiet_window=%0d..%0d credit_leave_outs=%0d longest_throttle_wait act=%0d rd=%0d wr=%0d bound=%0d",
               quiet_start, quiet_end, held, env.late_wait[0], env.late_wait[1], env.late_wait[2], wait_bound);
      foreach (env.late_wait[k])
        if (env.late_wait[k] > longint'(wait_bound))
          fail($sformatf("a %s first throttled between cycles %0d and %0d waited %0d cycles from that leave-out",
                         k == 0 ? "activate" : k == 1 ? "read" : "write", quiet_start, quiet_end, env.late_wait[k]));

      env.stop = 1'b1;
      wait_traffic();
      check_model();
    endtask

    // The estimate of cycle step_at starts a step on telemetry, which finishes in step_at + 6. The
    // last read of REJOIN at 1 must start by rejoin_end and the first at 0 end after it.
    function void check_alignment(longint last_one, longint first_zero);
      bit est_seen = 1'b0, step_seen = 1'b0;
      longint one_at = last_one < 0 ? -1 : rejoin_reads[last_one].first;
      longint zero_at = first_zero < 0 ? -1 : rejoin_reads[first_zero].last;
      foreach (probe_est_cycles[i]) if (probe_est_cycles[i] == step_at) est_seen = 1'b1;
      foreach (probe_steps[i]) if (probe_steps[i].cycle == step_at + 6) step_seen = 1'b1;
      $display("INFO %s POOL_STATUS.REJOIN last read 1 from cycle %0d, first read 0 up to cycle %0d", name, one_at,
               zero_at);
      if (!est_seen) fail($sformatf("no est_valid in cycle %0d", step_at));
      if (!step_seen) fail($sformatf("no loop step on a power source finished in cycle %0d", step_at + 6));
      if (last_one < 0 || first_zero != last_one + 1 || one_at > rejoin_end || zero_at <= rejoin_end)
        fail($sformatf("the rejoin did not end in cycle %0d (REJOIN last read 1 from %0d, first read 0 up to %0d)",
                       rejoin_end, one_at, zero_at));
      foreach (samples[i])
        if (samples[i].cycle > step_at - 2 * period && samples[i].cycle < step_at + 2 * period && samples[i].source != 0)
          fail($sformatf("STATUS.PWR_SRC read %0d in cycle %0d, the step must run on telemetry",
                         samples[i].source, samples[i].cycle));
    endfunction

    // SP1 of every step after the one across the rejoin end is the base limit
    function void check_setpoint();
      int after = 0, wrong = 0;
      foreach (probe_steps[i]) begin
        if (probe_steps[i].cycle <= step_at + 6) continue;
        after++;
        if (probe_steps[i].setpoint == base_limit) continue;
        wrong++;
        if (wrong <= 3)
          fail($sformatf("the step finishing in cycle %0d took SP1=%0d, the limit after the rejoin is %0d",
                         probe_steps[i].cycle, probe_steps[i].setpoint, base_limit));
      end
      $display("MEASURED pwr_rejoin_step steps_after=%0d steps_off_limit=%0d", after, wrong);
      if (after < quiet_to - 1) fail($sformatf("only %0d loop steps after the rejoin end", after));
    endfunction
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_pwr_cap_entry_limit t1;
    test_pwr_rejoin_step t2;
    case (name)
      "pwr_cap_entry_limit": begin t1 = new(name, vif, avif, seed); return t1; end
      "pwr_rejoin_step": begin t2 = new(name, vif, avif, seed); return t2; end
      default: return null;
    endcase
  endfunction
endpackage
