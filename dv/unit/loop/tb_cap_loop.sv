module tb_cap_loop;
  import tq_pkg::*;
  import tb_cap_loop_pkg::*;

  localparam int unsigned EST_CYCLES = 700;  // cycles between estimator pulses
  localparam int unsigned EST_DELAY = 11;  // period end to estimator pulse
  localparam int unsigned RANDOM_CYCLES = 200000;
  localparam int unsigned BACKGROUND_MW = 4000;

  // Withhold counts driven into the unit
  typedef enum int {
    HELD_PLANT,   // the credit withholds while the budget is below the demand
    HELD_NONE,
    HELD_CREDIT,
    HELD_SINGLE   // one leave-out of the credit alone in the middle of each period
  } held_mode_e;

  // DUT
  logic clk;
  logic rst_n;

  tq_cfg_if cfg_if ();
  tq_telem_if telem_if ();
  tq_energy_if energy_if ();
  tq_therm_if therm_if ();
  tq_limit_if limit_if ();
  tq_ecredit_if ecredit_if ();
  tq_loop_if loop_if ();
  tq_pool_if pool_if ();

  tq_cap_loop dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_if    (cfg_if.unit),
      .telem_if  (telem_if.unit),
      .energy_if (energy_if.unit),
      .therm_if  (therm_if.unit),
      .limit_if  (limit_if.loop),
      .ecredit_if(ecredit_if.loop),
      .loop_if   (loop_if.loop),
      .pool_if   (pool_if.loop)
  );

  tq_tb_clock u_clock (.clk(clk));

  `include "tb_loop_inputs.svh"

  // TESTBENCH STATE
  loop_ref                model;
  int unsigned            seed;
  longint unsigned        cycle;
  int unsigned            errors;
  int unsigned            updates;
  int unsigned            safe_cycles;
  int unsigned            emergency_cycles;
  cfg_t                   cfg;
  cfg_t                   next_cfg;
  bit                     commit_wanted;
  int unsigned            bucket_count;
  int unsigned            est_count;
  int unsigned            cmd_delay;
  pwr_src_e               source;
  int                     demand_mw;
  int                     cmd_mw;
  logic            [15:0] plant_mw;
  int unsigned            sample_wait;
  held_mode_e             held_mode;
  bit                     est_force;
  logic            [15:0] est_forced_mw;
  bit                     cmd_force;
  logic            [15:0] cmd_forced_mw;
  bit                     watch_switch;
  longint unsigned        switch_cycle;
  longint unsigned        update_cycle;
  longint unsigned        budget_cycle;
  longint unsigned        refill_cycle;
  logic            [15:0] budget_before;
  logic            [21:0] refill_before;
  int                     pool_offset;  // pool limit less PWR_LIMIT
  bit                     pool_use;
  int unsigned            rejoin_left;  // cycles of rejoin still to drive
  logic            [15:0] pool_floor;  // POOL_FLOOR, the limit is min(floor, PWR_LIMIT) in a rejoin
  int unsigned            floor_lag;  // cycles the limit stays at the floor after a rejoin
  int unsigned            floor_left;
  bit                     commit_before_est;  // the next commit falls in the cycle before est_valid
  bit                     switch_on_commit;  // the source changes in the cycle the commit shows
  pwr_src_e               commit_source;

  assign cfg_if.cfg = cfg;

  task automatic fail(string text);
    if (tq_tb_pkg::report(errors)) $display("MISMATCH seed=%0d cycle=%0d %s", seed, cycle, text);
  endtask

  // MODEL CHECK AT EVERY EDGE
  // Outputs are read before the edge updates them, then the model takes the same inputs.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (longint'(limit_if.rank_act_limit[s][r]) != model.limit[s*4+r])
            fail($sformatf(
                 "rank %0d.%0d limit %0d expected %0d",
                 s,
                 r,
                 limit_if.rank_act_limit[s][r],
                 model.limit[s*4+r]
                 ));
        end
        if (longint'(limit_if.subch_act_limit[s]) != model.limit[SUBCH_BASE+s])
          fail($sformatf(
               "subchannel %0d limit %0d expected %0d",
               s,
               limit_if.subch_act_limit[s],
               model.limit[SUBCH_BASE+s]
               ));
        if (longint'(limit_if.rd_rate[s]) != model.limit[RD_BASE+s])
          fail($sformatf(
               "read rate %0d is %0d expected %0d", s, limit_if.rd_rate[s], model.limit[RD_BASE+s]
               ));
        if (longint'(limit_if.wr_rate[s]) != model.limit[WR_BASE+s])
          fail($sformatf(
               "write rate %0d is %0d expected %0d", s, limit_if.wr_rate[s], model.limit[WR_BASE+s]
               ));
      end
      if (longint'(limit_if.chan_act_limit) != model.limit[CHAN_INDEX])
        fail($sformatf(
             "channel limit %0d expected %0d", limit_if.chan_act_limit, model.limit[CHAN_INDEX]));
      if (longint'(loop_if.budget) != (model.applied >> 12))
        fail($sformatf("budget %0d expected %0d", loop_if.budget, model.applied >> 12));
      if (longint'(ecredit_if.refill) != model.refill)
        fail($sformatf("refill %0d expected %0d", ecredit_if.refill, model.refill));
      if (ecredit_if.in_force != model.in_force || loop_if.in_force != model.in_force)
        fail($sformatf(
             "in force %0b and %0b expected %0b",
             ecredit_if.in_force,
             loop_if.in_force,
             model.in_force
             ));
      if (loop_if.safe != model.safe)
        fail($sformatf("safe %0b expected %0b", loop_if.safe, model.safe));
      if (loop_if.update != model.update)
        fail($sformatf("update %0b expected %0b", loop_if.update, model.update));
      if (pool_if.meas_valid != model.meas_valid || longint'(pool_if.meas_mw) != model.meas_mw ||
          pool_if.bound != model.meas_bound)
        fail($sformatf(
             "pool measurement %0d valid %0b bound %0b expected %0d valid %0b bound %0b",
             pool_if.meas_mw,
             pool_if.meas_valid,
             pool_if.bound,
             model.meas_mw,
             model.meas_valid,
             model.meas_bound
             ));
      if (dut.mean_usable != model.mean_usable || longint'(dut.mean_mw) != model.mean_mw)
        fail($sformatf(
             "period mean %0d usable %0b expected %0d usable %0b",
             dut.mean_mw,
             dut.mean_usable,
             model.mean_mw,
             model.mean_usable
             ));
      if (loop_if.update) begin
        real diff;
        updates++;
        diff = model.applied_real - real'(loop_if.budget);
        if (diff < 0.0 || diff >= 1.0)
          fail($sformatf(
               "budget %0d is off the real-valued model %f", loop_if.budget, model.applied_real));
      end
      if (watch_switch) begin
        if (telem_if.src_switch && switch_cycle == 0) begin
          switch_cycle  = cycle;
          budget_before = loop_if.budget;
          refill_before = ecredit_if.refill;
        end
        if (switch_cycle != 0 && loop_if.update && update_cycle == 0) update_cycle = cycle;
        if (switch_cycle != 0 && loop_if.budget != budget_before && budget_cycle == 0)
          budget_cycle = cycle;
        if (switch_cycle != 0 && ecredit_if.refill != refill_before && refill_cycle == 0)
          refill_cycle = cycle;
      end
      if (loop_if.safe) safe_cycles++;
      if (therm_if.emergency) emergency_cycles++;
      model.clock(cfg, cfg_if.bucket_end, therm_if.emergency, therm_if.step, cfg_if.period_end,
                  telem_if.pwr_src, longint'(telem_if.pwr_raw), telem_if.src_switch,
                  energy_if.est_valid, longint'(energy_if.est_mw), longint'(energy_if.est_cmd_mw),
                  longint'(ecredit_if.credit_held),
                  longint'(pool_if.limit), pool_if.in_use, pool_if.rejoin);
    end
  end

  // TIMEBASE, COMMITS AND THE POWER PLANT, DRIVEN BETWEEN EDGES
  // A commit pulse falls in a bucket_end cycle and the new set shows in the next cycle.
  always @(negedge clk) begin
    if (!rst_n) begin
      bucket_count = 0;
      est_count = 0;
      cmd_delay = 0;
    end else begin
      if (cfg_if.commit) begin
        cfg = next_cfg;
        commit_wanted = 1'b0;
        commit_before_est = 1'b0;
        if (switch_on_commit) source = commit_source;
        switch_on_commit = 1'b0;
      end
      bucket_count = cfg_if.bucket_end ? 0 : bucket_count + 1;
      cfg_if.bucket_end = bucket_count == int'(cfg.bucket_len) - 1;
      // A commit two cycles before the estimate pulse shows its set in the cycle of the pulse
      cfg_if.commit = commit_wanted &&
          (commit_before_est ? est_count == EST_CYCLES - 3 : cfg_if.bucket_end);

      // The credit holds command power to the budget while it is in force. Telemetry holds one
      // sample every 48 to 112 cycles, and the smoothed value is deliberately wrong, as the loop
      // must not use it.
      cmd_mw = loop_if.in_force && int'(loop_if.budget) < demand_mw ? int'(loop_if.budget) :
          demand_mw;
      plant_mw = 16'(int'(BACKGROUND_MW) + cmd_mw + int'($urandom_range(0, 400)));
      if (sample_wait == 0) begin
        telem_if.pwr_raw = plant_mw;
        sample_wait = $urandom_range(48, 112);
      end else begin
        sample_wait--;
      end
      telem_if.pwr_mw = plant_mw >> 1;
      telem_if.pwr_valid = 1'b1;

      case (held_mode)
        HELD_PLANT: begin
          ecredit_if.credit_held = (loop_if.in_force && int'(loop_if.budget) < demand_mw &&
                                    $urandom_range(0, 1) == 1) ? 4'($urandom_range(1, 4)) : '0;
        end
        HELD_NONE: ecredit_if.credit_held = '0;
        HELD_CREDIT: ecredit_if.credit_held = 4'd2;
        default: ecredit_if.credit_held = 4'(est_count == EST_CYCLES / 2);
      endcase

      // The command estimate changes two cycles after the estimate pulse
      est_count = (est_count == EST_CYCLES - 1) ? 0 : est_count + 1;
      cfg_if.period_end = est_count == EST_CYCLES - 1 - EST_DELAY;
      energy_if.est_valid = est_count == EST_CYCLES - 1;
      if (energy_if.est_valid) energy_if.est_mw = plant_mw - 16'd500;
      if (est_force) energy_if.est_mw = est_forced_mw;
      cmd_delay = energy_if.est_valid ? 2 : (cmd_delay == 0 ? 0 : cmd_delay - 1);
      if (cmd_delay == 1) energy_if.est_cmd_mw = 16'(cmd_mw);
      if (cmd_force) energy_if.est_cmd_mw = cmd_forced_mw;

      // The pool's limit, in use while it rejoins. The limit is min(POOL_FLOOR, PWR_LIMIT) in a
      // rejoin and for up to two cycles after it.
      pool_if.rejoin = rejoin_left != 0;
      pool_if.in_use = pool_use || pool_if.rejoin;
      if (rejoin_left != 0 || floor_left != 0)
        pool_if.limit = 16'(min2(longint'(pool_floor), longint'(cfg.pwr_limit)));
      else pool_if.limit = 16'(clip(longint'(cfg.pwr_limit) + pool_offset, 0, 65535));
      if (rejoin_left != 0) begin
        rejoin_left--;
        floor_left = floor_lag;
      end else if (floor_left != 0) begin
        floor_left--;
      end

      telem_if.src_switch = telem_if.pwr_src != source;
      telem_if.fallback = telem_if.pwr_src == SRC_TELEM && source != SRC_TELEM;
      telem_if.pwr_src = source;
    end
  end

  task automatic commit_cfg(cfg_t value);
    next_cfg = value;
    commit_wanted = 1'b1;
    do @(negedge clk); while (commit_wanted);
  endtask

  function automatic cfg_t random_cfg(cfg_t base);
    cfg_t c;
    int   w;
    c = base;
    c.mode = 4'($urandom);
    if ($urandom_range(0, 3) == 0) c.bucket_len = 9'($urandom_range(4, 256));
    w = 16 * int'(c.bucket_len);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) c.rank_act_limit[s][r] = 16'($urandom_range(1, w));
      c.subch_act_limit[s] = 16'($urandom_range(1, 2 * w));
      c.rd_rate[s] = 10'($urandom_range(1, 512));
      c.wr_rate[s] = 10'($urandom_range(1, 512));
    end
    c.chan_act_limit = 16'($urandom_range(1, 4 * w));
    c.ramp_act = 16'($urandom_range(1, 300));
    c.ramp_rate = 10'($urandom_range(1, 128));
    c.emer_act_limit = 16'($urandom_range(1, w));
    c.emer_rd_rate = 10'($urandom_range(1, 512));
    c.emer_wr_rate = 10'($urandom_range(1, 512));
    for (int k = 0; k < THERM_STEPS; k++) begin
      c.therm_act_limit[k] = 16'($urandom_range(1, w));
      c.therm_rd_rate[k]   = 10'($urandom_range(1, 512));
      c.therm_wr_rate[k]   = 10'($urandom_range(1, 512));
    end
    if ($urandom_range(0, 3) == 0) begin
      c.est_period = 20'($urandom_range(64, 2 * EST_CYCLES));
      c.est_recip  = 32'((64'd1 << 32) / 64'(c.est_period));
    end else begin
      c.est_period = 20'(EST_CYCLES);
      c.est_recip  = 32'((64'd1 << 32) / 64'(EST_CYCLES));
    end
    c.pwr_limit = 16'($urandom_range(9000, 36000));
    c.kp = 16'($urandom_range(0, 16'h0400));
    c.ki = 16'($urandom_range(0, 16'h1000));
    c.setpoint_step = 16'($urandom_range(1, 6000));
    c.budget_max = 16'($urandom_range(1, 16'hFFFF));
    c.budget_min = 16'($urandom_range(0, int'(c.budget_max)));
    c.safe_budget = 16'($urandom_range(int'(c.budget_min), int'(c.budget_max)));
    c.budget_step = 12'($urandom_range(1, 12'hFFF));
    c.ew_act = 16'($urandom_range(0, 8000));
    c.ew_rd = 16'($urandom_range(0, 8000));
    c.ew_wr = 16'($urandom_range(0, 8000));
    return c;
  endfunction

  task automatic run(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Returns 100 cycles after the next update pulse, when a rise has passed a bucket end too
  task automatic next_update(output int budget);
    do @(posedge clk); while (!loop_if.update);
    run(100);
    budget = int'(loop_if.budget);
  endtask

  // Sets the withhold counts from the cycle after the next period end on
  task automatic held_from_next_period(held_mode_e mode);
    do begin
      @(negedge clk);
      #1;
    end while (!cfg_if.period_end);
    held_mode = mode;
  endtask

  // Over three steps of a fixed error the budget moves by the given amount per step
  task automatic expect_steps(string what, held_mode_e mode, int delta);
    int b0, b1;
    held_from_next_period(mode);
    next_update(b0);
    for (int n = 0; n < 3; n++) begin
      next_update(b1);
      if (b1 - b0 != delta)
        fail($sformatf(
             "%s: budget moved from %0d to %0d in one step, expected %0d", what, b0, b1, delta));
      b0 = b1;
    end
  endtask

  task automatic expect_ceilings(string when);
    int w;
    w = 16 * int'(cfg.bucket_len);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++)
      if (int'(limit_if.rank_act_limit[s][r]) != w) fail({when, ": rank limit not at W"});
      if (int'(limit_if.subch_act_limit[s]) != 2 * w) fail({when, ": subchannel limit not at 2W"});
      if (limit_if.rd_rate[s] != RATE_FULL || limit_if.wr_rate[s] != RATE_FULL)
        fail({when, ": rate not at 512"});
    end
    if (int'(limit_if.chan_act_limit) != 4 * w) fail({when, ": channel limit not at 4W"});
    if (loop_if.budget != 16'hFFFF) fail({when, ": budget not full scale"});
  endtask

  // An entry whose commit also sets a new PWR_LIMIT, with a step that starts in the entry cycle:
  // either the estimate pulse falls in it or the source changes in it
  task automatic entry_with_step();
    cfg_t c;
    c = cfg;
    if (c.mode[MODE_PWRCAP]) begin
      c.mode[MODE_PWRCAP] = 1'b0;
      commit_cfg(c);
      run($urandom_range(0, 100));
    end
    c.mode[MODE_PWRCAP] = 1'b1;
    c.pwr_limit = 16'($urandom_range(9000, 36000));
    if ($urandom_range(0, 1) == 0) begin
      commit_before_est = 1'b1;
    end else begin
      switch_on_commit = 1'b1;
      commit_source = pwr_src_e'((int'(source) + int'($urandom_range(1, 2))) % 3);
    end
    commit_cfg(c);
  endtask

  // A rejoin whose last cycle falls one cycle before to three cycles after an estimate pulse, so
  // the step of that pulse starts while the setpoint tracks the rejoin and ends after it
  task automatic rejoin_over_step();
    int n, x;
    n = $urandom_range(4, 60);
    x = int'($urandom_range(0, 4)) - 1;
    do begin
      @(negedge clk);
      #1;
    end while (est_count != EST_CYCLES - 1 - (n - x));
    pool_floor = 16'($urandom_range(0, 30000));
    floor_lag = $urandom_range(0, 2);
    rejoin_left = n;
  endtask

  // An estimate far from the mean gives a large offset at the next step on the mean. The estimate
  // then jumps and the source falls back, so the step of the fallback may clip M at 0 or 65535.
  task automatic offset_swing();
    est_force = 1'b1;
    est_forced_mw = 16'($urandom_range(0, 65535));
    do begin
      @(negedge clk);
      #1;
    end while (!energy_if.est_valid);
    est_forced_mw = 16'($urandom_range(0, 65535));
    run($urandom_range(10, 300));
    source = pwr_src_e'($urandom_range(1, 2));
    run($urandom_range(10, 300));
    est_force = 1'b0;
  endtask

  initial begin
    cfg_t c;
    int unsigned random_cycles;
    int unsigned held_cycles;
    longint peak;
    int last_budget;
    int unsigned conv_waits;
    bit dropped;
    seed = tq_tb_pkg::seed_from_args();
    random_cycles = tq_tb_pkg::count_from_args("cycles", RANDOM_CYCLES);
    model = new();
    errors = 0;
    cycle = 0;
    cfg = tq_csr_pkg::CFG_RESET;
    cfg.est_period = 20'(EST_CYCLES);
    cfg.est_recip = 32'((64'd1 << 32) / 64'(EST_CYCLES));
    sample_wait = 0;
    commit_wanted = 1'b0;
    source = SRC_NONE;
    demand_mw = 30000;
    held_mode = HELD_PLANT;
    est_force = 1'b0;
    cmd_force = 1'b0;
    watch_switch = 1'b0;
    switch_cycle = 0;
    update_cycle = 0;
    budget_cycle = 0;
    refill_cycle = 0;
    pool_offset = 0;
    pool_use = 1'b0;
    rejoin_left = 0;
    pool_floor = 16'hFFFF;
    floor_lag = 0;
    floor_left = 0;
    commit_before_est = 1'b0;
    switch_on_commit = 1'b0;
    commit_source = SRC_NONE;
    pool_if.limit = cfg.pwr_limit;
    pool_if.in_use = 1'b0;
    pool_if.rejoin = 1'b0;
    idle_inputs(1'b1);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // RESET AND MONITOR MODE
    @(negedge clk);
    expect_ceilings("after reset");
    if (ecredit_if.refill != 22'd3276750) fail("refill after reset is not 3276750");
    if (ecredit_if.in_force) fail("credit in force after reset");
    run(500);
    expect_ceilings("monitor mode");
    if (ecredit_if.in_force) fail("credit in force in monitor mode");

    // STATIC BUDGET, TIGHTEN AND RELEASE
    c = cfg;
    c.mode = 4'b0001;
    c.rank_act_limit[0][1] = 16'd100;
    c.chan_act_limit = 16'd900;
    commit_cfg(c);
    run(3);
    if (limit_if.rank_act_limit[0][1] != 16'd100) fail("budget did not tighten in three cycles");
    c.mode = 4'b0000;
    commit_cfg(c);
    run(64 * 60);
    expect_ceilings("budget released");

    // ENTRY CLIPPED TO BUDGET_MAX, THEN AN EXIT HELD UNTIL THE REFILL REACHES THE PEAK
    // The commit follows an estimator pulse, so no step moves the budget before the checks.
    source = SRC_TELEM;
    c.pwr_limit = 16'd20000;
    c.budget_max = 16'd2500;
    c.budget_min = 16'd256;
    c.ew_act = 16'd4000;
    commit_cfg(c);
    do @(negedge clk); while (!energy_if.est_valid);
    cmd_force = 1'b1;
    cmd_forced_mw = 16'd3000;
    c.mode = 4'b0100;
    commit_cfg(c);
    run(3);
    if (loop_if.budget != 16'd2500)
      fail($sformatf("entry budget %0d, expected 2500", loop_if.budget));
    if (!loop_if.in_force) fail("credit not in force after entry");
    c.mode = 4'b0000;
    commit_cfg(c);
    peak = peak_of(cfg);
    held_cycles = 0;
    last_budget = int'(loop_if.budget);
    while (loop_if.in_force && held_cycles < 100000) begin
      @(negedge clk);
      held_cycles++;
      if (int'(loop_if.budget) != last_budget &&
          int'(loop_if.budget) != last_budget + int'(cfg.budget_step))
        fail($sformatf(
             "budget rose from %0d to %0d after exit, not by BUDGET_STEP",
             last_budget,
             loop_if.budget
             ));
      last_budget = int'(loop_if.budget);
      if (ecredit_if.in_force && longint'(ecredit_if.refill) >= peak + 50 * longint'(cfg.budget_step))
        fail($sformatf(
             "credit in force with the refill %0d well above the peak %0d", ecredit_if.refill, peak
             ));
    end
    if (held_cycles < 64 * 100) fail($sformatf("credit left force after %0d cycles", held_cycles));
    if (longint'(ecredit_if.refill) < peak)
      fail($sformatf(
           "credit left force with the refill %0d below the peak %0d", ecredit_if.refill, peak));
    if (loop_if.budget == 16'hFFFF) fail("budget reached full scale before the credit left force");

    // RE-ENTRY WHILE THE CREDIT IS STILL IN FORCE, CLIPPED TO BUDGET_MIN
    c.mode = 4'b0100;
    c.budget_max = 16'hFFFF;
    commit_cfg(c);
    run(64 * 40);
    cmd_forced_mw = 16'd100;
    c.mode = 4'b0000;
    commit_cfg(c);
    run(64 * 20);
    if (!loop_if.in_force) fail("credit left force too early for the re-entry test");
    do @(negedge clk); while (!energy_if.est_valid);
    c.mode = 4'b0100;
    c.budget_step = 12'd400;
    dropped = 1'b0;
    next_cfg = c;
    commit_wanted = 1'b1;
    while (commit_wanted) begin
      @(negedge clk);
      if (!loop_if.in_force) dropped = 1'b1;
    end
    run(3);
    if (dropped || !loop_if.in_force) fail("credit left force across the re-entry");
    if (loop_if.budget != 16'd256)
      fail($sformatf("re-entry budget %0d, expected BUDGET_MIN 256", loop_if.budget));
    cmd_force = 1'b0;

    // CLOSED LOOP ON TELEMETRY
    // With a plant gain of 1 and k_I = 0.5 the period mean settles within 3 % of the limit.
    run(EST_CYCLES * 30);
    if (model.mean_mw < 19400 || model.mean_mw > 20600 || !model.mean_usable)
      fail($sformatf(
           "period mean %0d usable %0b after 30 periods, limit 20000",
           model.mean_mw,
           model.mean_usable
           ));

    // SWITCH TO AN ESTIMATE FAR ABOVE THE LIMIT WHILE NO STEP RUNS
    do @(negedge clk); while (est_count != 100);
    est_force = 1'b1;
    est_forced_mw = 16'd60000;
    watch_switch = 1'b1;
    source = SRC_EST;
    run(40);
    watch_switch = 1'b0;
    if (update_cycle != switch_cycle + 8 || budget_cycle != switch_cycle + 8 ||
        refill_cycle != switch_cycle + 11)
      fail($sformatf(
           "source switch at %0d gave update at %0d, budget at %0d and refill at %0d",
           switch_cycle,
           update_cycle,
           budget_cycle,
           refill_cycle
           ));
    est_force = 1'b0;
    run(EST_CYCLES * 5 + 37);

    // SAFE LEVEL BELOW AND ABOVE THE BUDGET
    c.safe_budget = 16'd5000;
    commit_cfg(c);
    if (loop_if.budget <= 16'd5000) fail("budget too low for the safe level test");
    source = SRC_NONE;
    run(3);
    if (!loop_if.safe) fail("no safe level without a source");
    if (loop_if.budget != 16'd5000)
      fail($sformatf("safe budget %0d, expected 5000", loop_if.budget));
    c.safe_budget = 16'd9000;
    c.budget_step = 12'd100;
    commit_cfg(c);
    run(64 * 41);
    if (loop_if.budget != 16'd9000)
      fail($sformatf("safe budget %0d, expected 9000", loop_if.budget));

    // CONVERSIONS WAITING FOR THE MEAN PASSES
    // With 6-cycle buckets the budget ramps at a bucket end next to every third period end.
    c.safe_budget = 16'd12000;
    c.budget_step = 12'd1;
    c.bucket_len  = 9'd6;
    commit_cfg(c);
    conv_waits = model.conv_waits;
    run(EST_CYCLES * 9);
    if (model.conv_waits < conv_waits + 2)
      fail($sformatf(
           "%0d refill conversions waited for the mean passes in nine periods",
           model.conv_waits - conv_waits
           ));
    c.budget_step = 12'd100;
    c.bucket_len  = 9'd64;
    commit_cfg(c);
    source = SRC_TELEM;
    run(EST_CYCLES * 5);

    // FREEZE OF THE INTEGRATOR
    // On the estimate with KP = 0, an error of 1000 mW moves the budget by 500 mW per step. An
    // exit clears the estimator offset of the steps on the mean, and no step on the mean follows,
    // so the steps measure the forced estimate as it is.
    c.mode[MODE_PWRCAP] = 1'b0;
    commit_cfg(c);
    c.mode[MODE_PWRCAP] = 1'b1;
    c.kp = 16'd0;
    c.ki = 16'h0800;
    c.budget_step = 12'hFFF;
    est_force = 1'b1;
    est_forced_mw = 16'd19000;
    source = SRC_EST;
    commit_cfg(c);
    expect_steps("no leave-outs of the credit alone", HELD_NONE, 0);
    expect_steps("leave-outs of the credit alone", HELD_CREDIT, 500);
    expect_steps("one leave-out of the credit alone per period", HELD_SINGLE, 500);
    est_forced_mw = 16'd21000;
    expect_steps("falling under the freeze", HELD_NONE, -500);
    est_force = 1'b0;
    held_mode = HELD_PLANT;
    source = SRC_TELEM;
    c.kp = 16'h0100;
    commit_cfg(c);
    run(EST_CYCLES * 5);

    // STEP SEQUENCING: A DROPPED STEP, A DEFERRED STEP, A VOIDED MEAN
    do begin
      @(negedge clk);
      #1;
    end while (!energy_if.est_valid);
    @(negedge clk);
    #1 source = SRC_EST;
    run(EST_CYCLES);
    do begin
      @(negedge clk);
      #1;
    end while (est_count != EST_CYCLES - 4);
    source = SRC_TELEM;
    run(EST_CYCLES);
    do @(negedge clk); while (!cfg_if.period_end);
    run(2);
    source = SRC_EST;
    run(3);
    source = SRC_TELEM;
    run(EST_CYCLES * 3);

    // THERMAL STEPS AND EMERGENCY
    c.mode = 4'b1100;
    commit_cfg(c);
    therm_if.step[1] = 3'd3;
    run(300);
    therm_if.emergency = 1'b1;
    run(190);
    therm_if.emergency = 1'b0;
    therm_if.step[1]   = 3'd0;
    run(3000);

    // RANDOM MIX
    for (int unsigned n = 0; n < random_cycles;) begin
      int unsigned gap;
      longint unsigned start_cycle;
      start_cycle = cycle;
      gap = $urandom_range(1, 400);
      case ($urandom_range(
          0, 18
      ))
        0, 1: begin
          commit_cfg(random_cfg(cfg));
          gap = 0;
        end
        2, 3: therm_if.step[$urandom_range(0, 1)] = 3'($urandom_range(0, 7));
        4: therm_if.emergency = !therm_if.emergency;
        5: source = pwr_src_e'($urandom_range(0, 2));
        6: source = SRC_TELEM;
        7: demand_mw = $urandom_range(0, 40000);
        8: held_mode = held_mode_e'($urandom_range(0, 3));
        9: held_mode = HELD_PLANT;
        12: begin
          pool_offset = $urandom_range(0, 16000) - 8000;
          pool_use = $urandom_range(0, 1);
        end
        13: begin
          pool_floor = $urandom_range(0, 1) == 0 ? 16'hFFFF : 16'($urandom_range(0, 30000));
          floor_lag = $urandom_range(0, 2);
          rejoin_left = $urandom_range(1, 60);
        end
        14: begin
          pool_offset = 0;
          pool_use = 1'b0;
        end
        15: entry_with_step();
        16: rejoin_over_step();
        17: offset_swing();
        // a fallback and a return within a period
        18: begin
          if (source == SRC_TELEM) begin
            source = pwr_src_e'($urandom_range(1, 2));
            run($urandom_range(1, 600));
            source = SRC_TELEM;
          end
        end
        default: ;
      endcase
      run(gap);
      // the cycles the case waited count too
      n += int'(cycle - start_cycle) + 1;
    end
    therm_if.emergency = 1'b0;
    est_force = 1'b0;
    pool_offset = 0;
    pool_use = 1'b0;
    run(2000);

    if (updates < 50) fail($sformatf("only %0d controller updates seen", updates));
    if (safe_cycles == 0) fail("safe level never seen");
    if (emergency_cycles == 0) fail("emergency never seen");
    if (model.conv_waits == 0) fail("no refill conversion ever waited for the controller");
    if (model.ramp_rises == 0) fail("the budget never rose by a ramp step");
    if (model.entries == 0) fail("no entry seen");
    if (model.clipped_entries == 0) fail("no entry budget was ever clipped");
    if (model.forced_entries == 0) fail("no entry while the credit was in force");
    if (model.held_exits == 0) fail("the credit never stayed in force after an exit");
    if (model.frozen_rises == 0) fail("the freeze never dropped a rising term");
    if (model.frozen_falls == 0) fail("no falling term was seen under the freeze");
    if (model.free_rises == 0) fail("no rising term was ever kept");
    if (model.lone_leave_outs == 0) fail("no step followed a period with a single leave-out");
    if (model.dropped_steps == 0) fail("no step was ever dropped by a source switch");
    if (model.repeat_terms == 0) fail("no repeated step ever dropped its integral term");
    if (model.deferred_steps == 0) fail("no pending estimator pulse ever started a step");
    if (model.mean_steps == 0) fail("no telemetry step ever took the period mean");
    if (model.fallback_steps == 0) fail("no telemetry step ever fell back to the estimate");
    if (model.voided_means == 0) fail("no period mean was ever voided by a switch");
    if (model.clamped_means == 0) fail("no period mean was ever clamped to 0xFFFF");
    if (model.output_clips == 0) fail("the controller output was never clipped");
    if (model.pool_drops == 0) fail("no setpoint ever dropped to the pool's limit at once");
    if (model.pool_ramps == 0) fail("no setpoint above the limit ever ramped down");
    if (model.rejoin_tracks == 0) fail("the setpoint never followed the limit in a rejoin");
    if (model.measurements == 0) fail("no step ever gave the pool a measurement");
    if (model.limit_entries == 0) fail("no entry changed PWR_LIMIT in the same commit");
    if (model.entry_steps == 0) fail("no step started in an entry cycle");
    if (model.entry_limit_steps == 0)
      fail("no step started in an entry cycle whose commit changed PWR_LIMIT");
    if (model.rejoin_late_steps == 0)
      fail("no step started while the setpoint tracked a rejoin and finished after it");
    if (model.rejoin_moved_steps == 0)
      fail("no step of a rejoin wrote a limit other than its SP1");
    if (model.offset_steps == 0) fail("no step on the estimate had a non-zero offset");
    if (model.mean_offsets == 0) fail("no step on the mean set a non-zero offset");
    if (model.offset_clips == 0) fail("the estimate and its offset were never clipped");
    if (model.quick_returns == 0)
      fail("no return to telemetry within a period of its fallback with a non-zero offset");
    if (model.dropped_mean_steps == 0)
      fail("no switch dropped a step on the mean that had changed the offset");
    $display("SUMMARY seed=%0d cycles=%0d updates=%0d conv_waits=%0d ramp_rises=%0d", seed, cycle,
             updates, model.conv_waits, model.ramp_rises);
    $display("SUMMARY entries=%0d clipped_entries=%0d forced_entries=%0d held_exits=%0d",
             model.entries, model.clipped_entries, model.forced_entries, model.held_exits);
    $display("SUMMARY frozen_rises=%0d frozen_falls=%0d free_rises=%0d lone_leave_outs=%0d",
             model.frozen_rises, model.frozen_falls, model.free_rises, model.lone_leave_outs);
    $display("SUMMARY dropped_steps=%0d repeat_terms=%0d deferred_steps=%0d output_clips=%0d errors=%0d",
             model.dropped_steps, model.repeat_terms, model.deferred_steps, model.output_clips, errors);
    $display("SUMMARY mean_steps=%0d fallback_steps=%0d voided_means=%0d clamped_means=%0d",
             model.mean_steps, model.fallback_steps, model.voided_means, model.clamped_means);
    $display("SUMMARY pool_drops=%0d pool_ramps=%0d rejoin_tracks=%0d measurements=%0d",
             model.pool_drops, model.pool_ramps, model.rejoin_tracks, model.measurements);
    $display("SUMMARY limit_entries=%0d entry_steps=%0d entry_limit_steps=%0d", model.limit_entries,
             model.entry_steps, model.entry_limit_steps);
    $display("SUMMARY rejoin_steps=%0d rejoin_late_steps=%0d rejoin_moved_steps=%0d",
             model.rejoin_steps, model.rejoin_late_steps, model.rejoin_moved_steps);
    $display("SUMMARY offset_steps=%0d offset_clips=%0d mean_offsets=%0d quick_returns=%0d",
             model.offset_steps, model.offset_clips, model.mean_offsets, model.quick_returns);
    $display("SUMMARY dropped_mean_steps=%0d", model.dropped_mean_steps);
    if (errors != 0 || dut.u_chk.failures != 0)
      $fatal(
          1,
          "FAIL: test_loop seed=%0d errors=%0d checker failures=%0d",
          seed,
          errors,
          dut.u_chk.failures
      );
    $display("PASS: test_loop seed=%0d", seed);
    $finish;
  end

endmodule
