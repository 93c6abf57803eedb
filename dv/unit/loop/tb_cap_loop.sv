module tb_cap_loop;
  import tq_pkg::*;
  import tb_cap_loop_pkg::*;

  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned EST_CYCLES = 700;  // cycles between estimator pulses
  localparam int unsigned EST_DELAY = 11;  // period end to estimator pulse
  localparam int unsigned RANDOM_CYCLES = 200000;

  // DUT
  logic clk;
  logic rst_n;

  tq_cfg_if cfg_if ();
  tq_telem_if telem_if ();
  tq_energy_if energy_if ();
  tq_therm_if therm_if ();
  tq_limit_if limit_if ();
  tq_loop_if loop_if ();

  tq_cap_loop dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if.unit),
      .telem_if (telem_if.unit),
      .energy_if(energy_if.unit),
      .therm_if (therm_if.unit),
      .limit_if (limit_if.loop),
      .loop_if  (loop_if.loop)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TESTBENCH STATE
  loop_ref         model;
  int unsigned     seed;
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     updates;
  int unsigned     tightened;
  int unsigned     safe_cycles;
  int unsigned     emergency_cycles;
  cfg_t            cfg;
  cfg_t            next_cfg;
  bit              commit_wanted;
  int unsigned     bucket_count;
  int unsigned     est_count;
  pwr_src_e        source;
  logic [15:0]     plant_mw;
  int unsigned     sample_wait;
  bit              est_force;
  bit              kick_with_commit;
  bit              watch_switch;
  longint unsigned switch_cycle;
  longint unsigned update_cycle;
  longint unsigned limit_cycle;
  logic [15:0]     chan_before;

  assign cfg_if.cfg = cfg;

  task automatic fail(string text);
    errors++;
    if (errors <= REPORT_LIMIT) $display("MISMATCH seed=%0d cycle=%0d %s", seed, cycle, text);
  endtask

  // MODEL CHECK AT EVERY EDGE
  // Outputs are read before the edge updates them, then the model takes the same inputs.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (longint'(limit_if.rank_act_limit[s][r]) != model.limit[s*4+r])
            fail($sformatf("rank %0d.%0d limit %0d expected %0d", s, r,
                           limit_if.rank_act_limit[s][r], model.limit[s*4+r]));
        end
        if (longint'(limit_if.subch_act_limit[s]) != model.limit[SUBCH_BASE+s])
          fail($sformatf("subchannel %0d limit %0d expected %0d", s, limit_if.subch_act_limit[s],
                         model.limit[SUBCH_BASE+s]));
        if (longint'(limit_if.rd_rate[s]) != model.limit[RD_BASE+s])
          fail($sformatf("read rate %0d is %0d expected %0d", s, limit_if.rd_rate[s],
                         model.limit[RD_BASE+s]));
        if (longint'(limit_if.wr_rate[s]) != model.limit[WR_BASE+s])
          fail($sformatf("write rate %0d is %0d expected %0d", s, limit_if.wr_rate[s],
                         model.limit[WR_BASE+s]));
      end
      if (longint'(limit_if.chan_act_limit) != model.limit[CHAN_INDEX])
        fail($sformatf("channel limit %0d expected %0d", limit_if.chan_act_limit,
                       model.limit[CHAN_INDEX]));
      if (longint'(loop_if.frac) != (model.applied >> 12))
        fail($sformatf("frac %0h expected %0h", loop_if.frac, model.applied >> 12));
      if (loop_if.safe != model.safe) fail($sformatf("safe %0b expected %0b", loop_if.safe, model.safe));
      if (loop_if.update != model.update)
        fail($sformatf("update %0b expected %0b", loop_if.update, model.update));
      if (dut.mean_usable != model.mean_usable || longint'(dut.mean_mw) != model.mean_mw)
        fail($sformatf("period mean %0d usable %0b expected %0d usable %0b", dut.mean_mw,
                       dut.mean_usable, model.mean_mw, model.mean_usable));
      if (loop_if.update) begin
        real diff;
        updates++;
        diff = model.applied_real - real'(loop_if.frac);
        if (diff < 0.0 || diff >= 1.0)
          fail($sformatf("frac %0d is off the real-valued model %f", loop_if.frac,
                         model.applied_real));
      end
      if (watch_switch) begin
        if (telem_if.src_switch && switch_cycle == 0) begin
          switch_cycle = cycle;
          chan_before = limit_if.chan_act_limit;
        end
        if (switch_cycle != 0 && loop_if.update && update_cycle == 0) update_cycle = cycle;
        if (switch_cycle != 0 && limit_if.chan_act_limit != chan_before && limit_cycle == 0)
          limit_cycle = cycle;
      end
      if (loop_if.safe) safe_cycles++;
      if (therm_if.emergency) emergency_cycles++;
      model.clock(cfg, cfg_if.bucket_end, therm_if.emergency, therm_if.step, cfg_if.period_end,
                  telem_if.pwr_src, longint'(telem_if.pwr_raw), telem_if.src_switch,
                  energy_if.est_valid, longint'(energy_if.est_mw));
    end
  end

  // TIMEBASE, COMMITS AND THE POWER PLANT, DRIVEN BETWEEN EDGES
  // A commit pulse falls in a bucket_end cycle and the new set shows in the next cycle.
  always @(negedge clk) begin
    if (!rst_n) begin
      bucket_count = 0;
      est_count = 0;
    end else begin
      if (cfg_if.commit) begin
        cfg = next_cfg;
        commit_wanted = 1'b0;
    est_force = 1'b0;
    kick_with_commit = 1'b0;
    watch_switch = 1'b0;
    switch_cycle = 0;
    update_cycle = 0;
    limit_cycle = 0;
      end
      bucket_count = cfg_if.bucket_end ? 0 : bucket_count + 1;
      cfg_if.bucket_end = bucket_count == int'(cfg.bucket_len) - 1;
      cfg_if.commit = cfg_if.bucket_end && commit_wanted;

      // Power responds to the applied fraction, and telemetry holds one sample every 48 to 112
      // cycles. The smoothed value is deliberately wrong, as the loop must not use it.
      plant_mw = 16'(8000 + (30000 * int'(loop_if.frac)) / 65536 + int'($urandom_range(0, 4000)));
      if (sample_wait == 0) begin
        telem_if.pwr_raw = plant_mw;
        sample_wait = $urandom_range(48, 112);
      end else begin
        sample_wait--;
      end
      telem_if.pwr_mw = plant_mw >> 1;
      telem_if.pwr_valid = 1'b1;
      est_count = (est_count == EST_CYCLES - 1) ? 0 : est_count + 1;
      cfg_if.period_end = est_count == EST_CYCLES - 1 - EST_DELAY;
      energy_if.est_valid = est_count == EST_CYCLES - 1;
      if (energy_if.est_valid) energy_if.est_mw = plant_mw - 16'd500;
      if (est_force) energy_if.est_mw = 16'd60000;

      // An estimator pulse just before a commit lines a step up with the new window's multiply
      if (kick_with_commit && commit_wanted && bucket_count == int'(cfg.bucket_len) - 2)
        energy_if.est_valid = 1'b1;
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
      c.therm_rd_rate[k] = 10'($urandom_range(1, 512));
      c.therm_wr_rate[k] = 10'($urandom_range(1, 512));
    end
    if ($urandom_range(0, 3) == 0) begin
      c.est_period = 20'($urandom_range(64, 2 * EST_CYCLES));
      c.est_recip  = 32'((64'd1 << 32) / 64'(c.est_period));
    end else begin
      c.est_period = 20'(EST_CYCLES);
      c.est_recip  = 32'((64'd1 << 32) / 64'(EST_CYCLES));
    end
    c.pwr_limit = 16'($urandom_range(9000, 36000));
    c.kp = 16'($urandom_range(0, 16'h4000));
    c.ki = 16'($urandom_range(0, 16'h2000));
    c.setpoint_step = 16'($urandom_range(1, 6000));
    c.frac_max = 16'($urandom_range(1, 16'hFFFF));
    c.frac_min = 16'($urandom_range(0, int'(c.frac_max)));
    c.safe_frac = 16'($urandom_range(int'(c.frac_min), int'(c.frac_max)));
    return c;
  endfunction

  task automatic run(int unsigned cycles);
    repeat (cycles) @(negedge clk);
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
    if (loop_if.frac != 16'hFFFF) fail({when, ": fraction not full scale"});
  endtask

  initial begin
    cfg_t c;
    int unsigned random_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = RANDOM_CYCLES;
    void'($urandom(seed));
    model = new();
    errors = 0;
    cycle = 0;
    cfg = tq_csr_pkg::CFG_RESET;
    cfg.est_period = 20'(EST_CYCLES);
    cfg.est_recip = 32'((64'd1 << 32) / 64'(EST_CYCLES));
    sample_wait = 0;
    commit_wanted = 1'b0;
    source = SRC_NONE;
    cfg_if.commit = 1'b0;
    cfg_if.bucket_end = 1'b0;
    cfg_if.window_end = 1'b0;
    cfg_if.period_end = 1'b0;
    cfg_if.bucket = '0;
    telem_if.pwr_valid = 1'b0;
    telem_if.pwr_mw = '0;
    telem_if.pwr_raw = '0;
    telem_if.pwr_src = SRC_NONE;
    telem_if.src_switch = 1'b0;
    telem_if.temp_valid = '0;
    telem_if.temp = '0;
    telem_if.temp_raw = '0;
    telem_if.temp_lost = '0;
    telem_if.pt_reject = '0;
    telem_if.tt_reject = '0;
    telem_if.fallback = 1'b0;
    energy_if.est_valid = 1'b0;
    energy_if.est_mw = '0;
    therm_if.emergency = 1'b0;
    therm_if.emergency_rise = 1'b0;
    therm_if.step = '0;
    therm_if.step_change = '0;
    therm_if.pd_req = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // RESET AND MONITOR MODE
    @(negedge clk);
    expect_ceilings("after reset");
    run(500);
    expect_ceilings("monitor mode");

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

    // POWER CAP ON TELEMETRY, THEN ESTIMATOR, THEN NO SOURCE
    c.mode = 4'b0100;
    c.pwr_limit = 16'd20000;
    c.kp = 16'h1000;
    c.ki = 16'h0800;
    commit_cfg(c);
    source = SRC_TELEM;
    run(EST_CYCLES * 30);
    if (loop_if.frac == 16'hFFFF) fail("power cap never lowered the fraction");
    if (limit_if.chan_act_limit == 16'd4096) fail("power cap never lowered the channel limit");
    // Switch to an estimate far above the limit while no step runs
    do @(negedge clk); while (est_count != 100);
    est_force = 1'b1;
    watch_switch = 1'b1;
    source = SRC_EST;
    run(40);
    watch_switch = 1'b0;
    if (update_cycle != switch_cycle + 8 || limit_cycle != switch_cycle + 13)
      fail($sformatf("source switch at %0d gave update at %0d and limits at %0d", switch_cycle,
                     update_cycle, limit_cycle));
    est_force = 1'b0;
    run(EST_CYCLES * 5 + 37);
    source = SRC_NONE;
    run(200);
    if (!loop_if.safe) fail("no safe level without a source");
    source = SRC_TELEM;
    run(EST_CYCLES * 5);

    // STEP SEQUENCING: A DROPPED STEP, A DEFERRED STEP, A WAITING SCALE MULTIPLY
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
    // A switch while the mean of a whole period is converted voids it
    do @(negedge clk); while (!cfg_if.period_end);
    run(2);
    source = SRC_EST;
    run(3);
    source = SRC_TELEM;
    run(EST_CYCLES * 3);
    kick_with_commit = 1'b1;
    c.bucket_len = 9'd48;
    commit_cfg(c);
    kick_with_commit = 1'b0;
    run(EST_CYCLES);

    // THERMAL STEPS AND EMERGENCY
    c.mode = 4'b1100;
    commit_cfg(c);
    therm_if.step[1] = 3'd3;
    run(300);
    therm_if.emergency = 1'b1;
    run(190);
    therm_if.emergency = 1'b0;
    therm_if.step[1] = 3'd0;
    run(3000);

    // RANDOM MIX
    for (int unsigned n = 0; n < random_cycles; ) begin
      int unsigned gap;
      gap = $urandom_range(1, 400);
      case ($urandom_range(0, 9))
        0, 1: begin
          commit_cfg(random_cfg(cfg));
          gap = 0;
        end
        2, 3: therm_if.step[$urandom_range(0, 1)] = 3'($urandom_range(0, 7));
        4: therm_if.emergency = !therm_if.emergency;
        5: source = pwr_src_e'($urandom_range(0, 2));
        6: source = SRC_TELEM;
        default: ;
      endcase
      run(gap);
      n += gap + 1;
    end
    therm_if.emergency = 1'b0;
    run(2000);

    if (updates < 50) fail($sformatf("only %0d controller updates seen", updates));
    if (safe_cycles == 0) fail("safe level never seen");
    if (emergency_cycles == 0) fail("emergency never seen");
    if (model.scale_waits == 0) fail("no scale multiply ever waited for the controller");
    if (model.ramp_holds == 0) fail("the fraction ramp never held");
    if (model.dropped_steps == 0) fail("no step was ever dropped by a source switch");
    if (model.deferred_steps == 0) fail("no pending estimator pulse ever started a step");
    if (model.mean_steps == 0) fail("no telemetry step ever took the period mean");
    if (model.fallback_steps == 0) fail("no telemetry step ever fell back to the estimate");
    if (model.voided_means == 0) fail("no period mean was ever voided by a switch");
    if (model.clamped_means == 0) fail("no period mean was ever clamped to 0xFFFF");
    $display("SUMMARY seed=%0d cycles=%0d updates=%0d scale_waits=%0d ramp_holds=%0d",
             seed, cycle, updates, model.scale_waits, model.ramp_holds);
    $display("SUMMARY dropped_steps=%0d deferred_steps=%0d errors=%0d", model.dropped_steps,
             model.deferred_steps, errors);
    $display("SUMMARY mean_steps=%0d fallback_steps=%0d voided_means=%0d clamped_means=%0d",
             model.mean_steps, model.fallback_steps, model.voided_means, model.clamped_means);
    if (errors != 0 || dut.u_chk.failures != 0)
      $fatal(1, "FAIL: test_loop seed=%0d errors=%0d checker failures=%0d", seed, errors,
             dut.u_chk.failures);
    $display("PASS: test_loop seed=%0d", seed);
    $finish;
  end

endmodule
