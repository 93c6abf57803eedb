package tq_pwr_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;
  import tq_pwr_env_pkg::*;

  function automatic real abs_real(real x);
    return x < 0.0 ? -x : x;
  endfunction

  // BASE TEST
  class tq_pwr_test extends tq_top_test;
    tq_pwr_env pwr;
    bit traffic_done = 1'b1;
    bit credit_only;  // the energy credit is the one permit the reference model does not know
    int starve_bound;  // STARVE_BOUND the test programmed, 0 when the environment does not check it

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    // Runs whose permits follow the power loop, the thermal steps or the emergency level are
    // compared end to end only, so the exact comparison is switched off
    function void inexact();
      cfg.exact = 1'b0;
      cfg.budget_cycles = 2_000_000;
    endfunction

    task start_pwr();
      env.model.credit_only = credit_only && !cfg.exact;
      pwr = new(env, vif, pwr_vif);
      fork
        pwr.run();
      join_none
      pwr.wait_cycles(1);
    endtask

    task traffic(longint cycles);
      traffic_done = 1'b0;
      fork
        begin
          env.run_traffic(cycles);
          traffic_done = 1'b1;
        end
      join_none
    endtask

    task wait_traffic();
      while (!traffic_done) pwr.wait_cycles(1);
    endtask

    task wait_cycles(int n);
      pwr.wait_cycles(n);
    endtask

    function longint now();
      return pwr.cycle;
    endfunction

    // Leave-outs under the power cap against the reference model: the credit never holds back an
    // exempt, urgent, forced or minimum-share candidate, the block passes nothing the model leaves
    // out, and a rank whose activate a throttle withheld already holds MIN_SHARE in its window
    function void check_model();
      tq_cmd_ref_model m = env.model;
      if (!m.credit_only) return;
      $display("SUMMARY %s credit_leave_outs act=%0d rd=%0d wr=%0d credit_errors=%0d pass_errors=%0d share_checked=%0d share_errors=%0d share_passes=%0d expired_bank_candidates=%0d",
               name, m.credit_left[0][0] + m.credit_left[1][0], m.credit_left[0][1] + m.credit_left[1][1],
               m.credit_left[0][2] + m.credit_left[1][2], m.credit_errors, m.pass_errors, m.share_checked,
               m.share_errors, m.share_passes, m.expired_checked);
      if (m.credit_errors > 0) fail($sformatf("%0d leave-outs that the energy credit may not make", m.credit_errors));
      if (m.pass_errors > 0) fail($sformatf("%0d passes the reference model leaves out", m.pass_errors));
      if (m.share_errors > 0)
        fail($sformatf("%0d activates withheld by a throttle with the rank below MIN_SHARE in its window", m.share_errors));
      if (m.credit_left_total() == 0) fail("the energy credit withheld nothing, so the power cap never bound");
      if (starve_bound > 0) begin
        $display("SUMMARY %s throttled_again_after_starve_bound=%0d starve_bound=%0d longest_wait_from_first_throttle act=%0d rd=%0d wr=%0d",
                 name, env.over_bound, starve_bound, env.max_throttle_wait[0], env.max_throttle_wait[1],
                 env.max_throttle_wait[2]);
        if (env.over_bound > 0)
          fail($sformatf("%0d commands throttled again %0d cycles or more after their first throttle leave-out",
                         env.over_bound, starve_bound));
      end
    endfunction

    task read_status(output bit [31:0] data);
      reg_read(REG_STATUS, data);
    endtask

    task wait_status(string what, bit [31:0] mask, bit [31:0] value, int limit, output longint seen);
      bit [31:0] st;
      longint start = now();
      seen = -1;
      while (now() - start < limit) begin
        read_status(st);
        if ((st & mask) == value) begin
          seen = now();
          return;
        end
      end
      fail($sformatf("%s not seen in STATUS within %0d cycles (STATUS=%h)", what, limit, st));
    endtask
  endclass

  // EMERGENCY: qualified level to the first withheld activate, over random pin phases
  class test_pwr_emergency extends tq_pwr_test;
    int trials = 24;
    int filter;
    int worst_qual = -1000, worst_pin = -1000, best_pin = 1000, worst_late = 0;
    real sum_qual, worst_pin_ns;
    int measured, tried;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.budget_cycles = 2_000_000;
      cfg.density = 2;
      cfg.p_full = 70;
      cfg.p_idle = 0;
      cfg.req_rate = 100;
      cfg.p_row_hit = 0;
      cfg.p_ap = 100;
      cfg.p_write = 30;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
      cfg.p_mode = 0;
    endfunction

    virtual task body();
      start_pwr();
      pwr.log_acts = 1'b1;
      traffic(64'd1_000_000);
      wait_cycles(3000);
      for (int f = 0; f < 4; f++) begin
        program_emergency((f + seed) % 4 + 1);
        for (int t = 0; t < trials / 4; t++) trial($urandom_range(90, 30));
        glitch();
      end
      env.stop = 1'b1;
      wait_traffic();
      report();
    endtask

    // The starvation guard is pushed out of reach, since a forced pass may override the emergency
    task program_emergency(int f);
      filter = f;
      reg_write(REG_STARVE_BOUND, 32'hFFFF);
      reg_write(REG_EMER_CFG, 32'(filter - 1));
      reg_write(REG_EMER_ACT_LIMIT, 32'd1);
      reg_write(REG_EMER_COL_RATE, {16'd512, 16'd512});
      reg_commit();
    endtask

    function void report();
      if (tried == 0 || measured == 0) fail("no emergency trial was measured");
      $display("MEASURED emergency_qual_to_withhold_cycles max=%0d trials=%0d (cycles after the qualified rise in which an activate the emergency budget forbids still passed)",
               worst_late, measured);
      $display("MEASURED emergency_first_withheld_after_qualification_cycles max=%0d mean=%0.2f", worst_qual,
               measured > 0 ? sum_qual / measured : 0.0);
      $display("MEASURED emergency_pin_to_withhold_cycles min=%0d max=%0d max_ns=%0.2f", best_pin, worst_pin,
               worst_pin_ns);
      if (worst_late > 8)
        fail($sformatf("activates the emergency forbids passed up to %0d cycles after qualification", worst_late));
    endfunction

    // Every activate decided from the qualified rise on, to a rank whose window already holds an
    // activate, must be withheld (EMER_ACT_LIMIT is 1). Activates of the same kind decided between
    // the pin and the rise must pass unless the cycle-exact comparison explains the leave-out.
    task trial(int hold);
      longint n, q, fall_q, first = -1, last_pass = -1;
      int early = 0, exhausted = 0, lat, logged;
      bit [31:0] events_before, events_after;

      wait_cycles($urandom_range(40, 1));
      reg_read(REG_EMERGENCY_EVENTS, events_before);
      pwr.offer_log.delete();
      pwr.emer.drive(1'b1);
      n = pwr.emer.edge_cycle;
      q = n + filter + 2;
      wait_cycles(hold);
      pwr.emer.drive(1'b0);
      fall_q = pwr.emer.edge_cycle + filter + 2;
      wait_cycles(filter + 12);
      reg_read(REG_EMERGENCY_EVENTS, events_after);
      if (events_after - events_before != 1)
        fail($sformatf("pin cycle %0d: EMERGENCY_EVENTS rose by %0d, expected 1", n, events_after - events_before));
      tried++;

      // decisions fall two cycles after the offer
      foreach (pwr.offer_log[i]) begin
        tq_act_offer a = pwr.offer_log[i];
        longint d = a.cycle + 2;
        if (d < n || d >= fall_q || !a.exhausted) continue;
        if (d < q) begin
          if (!a.accepted) early++;
          continue;
        end
        exhausted++;
        if (a.accepted) last_pass = d;
        else if (first < 0) first = d;
      end
      logged = pwr.offer_log.size();
      pwr.offer_log.delete();
      if (exhausted == 0) begin
        $display("INFO %s pin cycle %0d: no activate to an exhausted rank under emergency, not measured (activates logged %0d)",
                 name, n, logged);
        return;
      end
      measured++;
      lat = last_pass < 0 ? 0 : int'(last_pass - q + 1);
      if (lat > worst_late) worst_late = lat;
      if (first >= 0) begin
        sum_qual += real'(first - q);
        if (first - q > worst_qual) worst_qual = int'(first - q);
        if (first - n > worst_pin) begin
          worst_pin = int'(first - n);
          worst_pin_ns = (real'(first + 1 - n) * 10.0 - real'(pwr.emer.edge_phase)) * 0.3125;
        end
        if (first - n < best_pin) best_pin = int'(first - n);
      end
      $display("INFO %s F=%0d pin_cycle=%0d phase=%0d qualified=%0d first_withheld=%0d exhausted_offers=%0d passed_late=%0d withheld_before_rise=%0d",
               name, filter, n, pwr.emer.edge_phase, q, first, exhausted, lat, early);
      if (lat > 0)
        fail($sformatf("pin cycle %0d, F=%0d: an activate to an exhausted rank passed %0d cycles after qualification",
                       n, filter, lat - 1));
      if (early > 0 && !cfg.exact)
        $display("INFO %s %0d activates left out between the pin and the qualified rise", name, early);
    endtask

    // A pulse seen by fewer than F edges is never qualified, so EMERGENCY_EVENTS must not move
    task glitch();
      bit [31:0] before_count, after_count;
      longint n;
      int left = 0, edges;
      if (filter < 2) return;
      reg_read(REG_EMERGENCY_EVENTS, before_count);
      pwr.offer_log.delete();
      edges = $urandom_range(filter - 1, 1);
      pwr.emer.pulse(edges);
      n = pwr.emer.edge_cycle;
      wait_cycles(filter + 16);
      reg_read(REG_EMERGENCY_EVENTS, after_count);
      foreach (pwr.offer_log[i]) if (pwr.offer_log[i].cycle + LATENCY > n && !pwr.offer_log[i].accepted) left++;
      pwr.offer_log.delete();
      $display("INFO %s F=%0d pulse of %0d edges at cycle %0d, EMERGENCY_EVENTS %0d to %0d, activates left out after it %0d",
               name, filter, edges, n, before_count, after_count, left);
      if (after_count != before_count)
        fail($sformatf("a pulse of %0d edges (F=%0d) at cycle %0d was qualified", edges, filter, n));
    endtask
  endclass

  // POWER CAP: steps of PWR_LIMIT down and up, measured on the own DRAM power model
  // The test name gives the traffic mix and the telemetry: pwr_cap_<reads|mixed|acts>_<clean|corrupt>.
  class test_pwr_cap extends tq_pwr_test;
    int period = 6144;
    int kp = 'h0100, ki = 'h0800, sp_step = 900;  // gain rule, the same for every mix
    int safe_budget = 4096, budget_min = 256, budget_max = 'hFFFF;
    int credit_depth = 16384, budget_step = 16;
    int pullin_timeout = 16, cas_depth = 8;
    int bucket_len = 16;
    int slew = 1000, range_min = 0, range_max = 8000, status_mask = 'hFFFF;
    int interval_min = 50, interval_max = 70;
    real noise_mw = 8.0, noise_pct = 0.0;
    bit above_weights;  // DRAM energies above the EW_* reset values, which stay in force
    longint capped_from;  // cycle of the cap-on commit
    int settle_limit = 64000, tail = 16384;
    int loop_delay = 110;  // period end to refill change, with margin
    real band = 0.03, overshoot_limit = 0.05;
    int corrupt = 0;  // per mille of telemetry samples
    string mix = "reads";

    // figures of each step, 0 down and 1 up
    int step_limit[2];
    longint step_settling[2];
    real step_overshoot[2], step_worst[2];
    bit step_met[2], step_run[2];

    // per block of the latest step: leave-outs put down to the credit, LOOP_BUDGET at its end and
    // the fallbacks in it (each fallback and return adds two controller steps)
    longint block_held[$];
    int block_budget[$];
    int block_fallbacks[$];
    string block_notes[$];  // credit at its depth, background, mix and loop steps of each block
    bit main_apb, lull_apb;  // a second thread may read registers, so the two take turns

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      inexact();
      credit_only = 1'b1;
      cfg.density = 4;
      cfg.p_full = 80;
      cfg.p_idle = 0;
      cfg.req_rate = 100;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
      cfg.p_mode = 0;
      if (name.len() > 8 && name.substr(0, 7) == "pwr_cap_") begin
        string rest = name.substr(8, name.len() - 1);
        for (int i = 0; i < rest.len(); i++) begin
          if (rest[i] == "_") begin
            mix = rest.substr(0, i - 1);
            corrupt = rest.substr(i + 1, rest.len() - 1) == "corrupt" ? 100 : 0;
            case_setup();
            break;
          end
        end
      end
      case (mix)
        "mixed": begin
          cfg.p_row_hit = 40;
          cfg.p_ap = 40;
          cfg.p_write = 40;
        end
        "acts": begin
          cfg.p_row_hit = 5;
          cfg.p_ap = 80;
          cfg.p_write = 30;
        end
        default: begin
          mix = "reads";
          cfg.p_row_hit = 80;
          cfg.p_ap = 20;
          cfg.p_write = 0;
        end
      endcase
      void'($value$plusargs("pullin_timeout=%d", pullin_timeout));
      void'($value$plusargs("period=%d", period));
      void'($value$plusargs("bucket=%d", bucket_len));
      void'($value$plusargs("sp_step=%d", sp_step));
      void'($value$plusargs("slew=%d", slew));
      void'($value$plusargs("range_max=%d", range_max));
      void'($value$plusargs("interval_min=%d", interval_min));
      void'($value$plusargs("interval_max=%d", interval_max));
    endfunction

    // Clean and corrupted cases differ only in the corruption. Both run on a DRAM whose energies
    // the weights underestimate, and with the telemetry checks of the corruption profile.
    function void case_setup();
      above_weights = 1'b1;
      status_mask = 'h0001;
      range_min = 300;
      range_max = 50000;
      slew = 400;
      interval_min = 56;
      interval_max = 72;
      noise_mw = 0.0;
      noise_pct = 1.0;
    endfunction

    // Energies of the DRAM model, programmed into EW_* as they are unless the model lies above them
    task program_weights();
      if (above_weights) begin
        model_above_weights();
        return;
      end
      pwr.dram.set_weights(4000, 3000, 3200, 40000, 6000, 150, 60, 15);
      reg_write(REG_EW_CMD0, {16'd3000, 16'd4000});
      reg_write(REG_EW_CMD1, 32'd3200);
      reg_write(REG_EW_REF, {16'd6000, 16'd40000});
      reg_write(REG_EW_BG0, {16'd60, 16'd150});
      reg_write(REG_EW_BG1, 32'd15);
    endtask

    // EW_* keep their reset values, and the DRAM model draws 5 to 10 % more per command and per
    // rank and cycle, so the estimate reads low by the error of the weights
    task model_above_weights();
      bit [31:0] cmd0, cmd1, refresh, bg0, bg1;
      int weight[8], energy[8] = '{2200, 1300, 1500, 42000, 6500, 650, 270, 65};
      string label[8] = '{"act", "rd", "wr", "ref_ab", "ref_sb", "active", "pd", "sr"};
      string note = "";
      reg_read(REG_EW_CMD0, cmd0);
      reg_read(REG_EW_CMD1, cmd1);
      reg_read(REG_EW_REF, refresh);
      reg_read(REG_EW_BG0, bg0);
      reg_read(REG_EW_BG1, bg1);
      weight = '{int'(cmd0[15:0]), int'(cmd0[31:16]), int'(cmd1[15:0]), int'(refresh[15:0]),
                 int'(refresh[31:16]), int'(bg0[15:0]), int'(bg0[31:16]), int'(bg1[15:0])};
      pwr.dram.set_weights(energy[0], energy[1], energy[2], energy[3], energy[4], energy[5], energy[6],
                           energy[7]);
      foreach (energy[i]) begin
        real ratio = weight[i] > 0 ? real'(energy[i]) / real'(weight[i]) : 0.0;
        note = {note, $sformatf(" %s=%0d/%0d(+%0.1f%%)", label[i], energy[i], weight[i], 100.0 * (ratio - 1.0))};
        if (ratio < 1.04 || ratio > 1.11)
          fail($sformatf("DRAM model %s energy %0d pJ is not 4 to 11 %% above the EW weight %0d", label[i],
                         energy[i], weight[i]));
      end
      $display("INFO %s DRAM model energy/EW weight in pJ:%s", name, note);
    endtask

    // The period must hold a whole number of windows and at least five loop delays
    task program_loop(int limit);
      if (period % (16 * bucket_len) != 0 || period < 5 * loop_delay)
        fail($sformatf("EST_PERIOD %0d is not a whole number of windows of %0d cycles of at least %0d cycles",
                       period, 16 * bucket_len, 5 * loop_delay));
      reg_write(REG_WINDOW, 32'(bucket_len));
      reg_write(REG_EST_PERIOD, 32'(period));
      starve_bound = 1024;
      env.starve_bound = starve_bound;
      reg_write(REG_STARVE_BOUND, 32'(starve_bound));
      reg_write(REG_PWR_LIMIT, 32'(limit));
      reg_write(REG_PI_GAIN, {16'(ki), 16'(kp)});
      reg_write(REG_PI_CFG, {16'(safe_budget), 16'(sp_step)});
      reg_write(REG_PI_LIMITS, {16'(budget_max), 16'(budget_min)});
      reg_write(REG_CREDIT_CFG, {12'(budget_step), 20'(credit_depth)});
      reg_write(REG_PT_STATUS_MASK, 32'(status_mask));
      reg_write(REG_PT_RANGE, {16'(range_max), 16'(range_min)});
      reg_write(REG_PT_SLEW, 32'(slew));
      reg_write(REG_PT_TIMING, {8'd0, 8'd4, 16'd2048});
      reg_write(REG_PT_RUNS, {16'd0, 8'd8, 8'd4});
      reg_write(REG_REF_CFG1, 32'(pullin_timeout));
      for (int s = 0; s < NUM_SUBCH; s++) begin
        reg_write(REG_RD_CAP0 + 12'(4 * s), {6'd0, 10'(cas_depth), 16'd512});
        reg_write(REG_WR_CAP0 + 12'(4 * s), {6'd0, 10'(cas_depth), 16'd512});
      end
    endtask

    // DIMMs below TEMP_HIGH keep the normal refresh interval
    task start_telemetry();
      pwr.sync_hot = 1'b1;
      pwr.temp.enabled = 1'b1;
      pwr.telem.interval_min = interval_min;
      pwr.telem.interval_max = interval_max;
      pwr.telem.noise_mw = noise_mw;
      pwr.telem.noise_pct = noise_pct;
      pwr.telem.range_max = range_max;
      pwr.telem.bad_status = 16'h0001;
      profile(corrupt);
      pwr.telem.enabled = 1'b1;
    endtask

    // Of every thousand samples at 100: 30 with status bit 0, 20 above range, 30 at 1.4 times the
    // power, 18 at half of it, and 2 that start a run of 9 identical values
    function void profile(int per_mille);
      pwr.telem.run_len = 9;
      pwr.telem.corrupt_profile(3 * per_mille, 2 * per_mille, 3 * per_mille, 18 * per_mille / 10, per_mille / 5);
    endfunction

    // Fallbacks and returns to telemetry in cycles [from, to), and the returns that came within
    // one estimation period of their fallback
    function void count_switches(longint from, longint to, output int fallbacks, output int returns,
                                 output int brief, input bit show = 1'b0);
      longint fell = -1;
      fallbacks = 0;
      returns = 0;
      brief = 0;
      for (int i = 1; i < pwr.source_value.size(); i++) begin
        longint at = pwr.source_cycle[i];
        if (at < from || at >= to) continue;
        if (pwr.source_value[i-1] == int'(SRC_TELEM)) begin
          fallbacks++;
          fell = at;
        end else if (pwr.source_value[i] == int'(SRC_TELEM) && fell >= 0) begin
          returns++;
          if (at - fell < period) brief++;
          if (show)
            $display("INFO %s fallback in cycle %0d, back on telemetry in cycle %0d after %0d cycles", name, fell,
                     at, at - fell);
          fell = -1;
        end
      end
      if (show && fell >= 0) $display("INFO %s fallback in cycle %0d, still on the estimate", name, fell);
    endfunction

    task take_apb();
      while (lull_apb) wait_cycles(1);
      main_apb = 1'b1;
    endtask

    task commit_limit(int limit, output longint at);
      take_apb();
      reg_write(REG_PWR_LIMIT, 32'(limit));
      reg_commit();
      main_apb = 1'b0;
      at = env.commit_cycle + 1;
    endtask

    // COUNTS AT A BLOCK EDGE
    typedef struct {
      longint cycle;
      longint force_cycles;
      longint depth_cycles;
      longint refill;
      longint lost;
      real bg_pj;
      longint cmds[4];
      longint credit_out;
      longint credit_only;
      longint other_out;
      int steps;
    } snap_t;

    snap_t block_edges[$];  // counts at the start of the step and at the end of every block

    function snap_t snapshot();
      snap_t n;
      n.cycle = now();
      n.force_cycles = probe_force_cycles;
      n.depth_cycles = probe_depth_cycles;
      n.refill = probe_refill;
      n.lost = probe_lost;
      n.bg_pj = pwr.dram.bg_pj;
      n.cmds[0] = pwr.dram.cmds[int'(CLS_ACT)];
      n.cmds[1] = pwr.dram.cmds[int'(CLS_RD)];
      n.cmds[2] = pwr.dram.cmds[int'(CLS_WR)];
      n.cmds[3] = pwr.dram.cmds[int'(CLS_REF_AB)] + pwr.dram.cmds[int'(CLS_REF_SB)];
      n.credit_out = probe_credit_out;
      n.credit_only = probe_credit_only;
      n.other_out = probe_other_out;
      n.steps = probe_steps.size();
      return n;
    endfunction

    // What moved between two edges: cycles with the credit capped at its depth and the refill that
    // the cap dropped, the refill itself, background power, the activate share of the energy of
    // activates, reads and writes, the mean of the good telemetry samples, and every loop step
    function string block_note(snap_t a, snap_t b);
      real cycles = real'(b.cycle - a.cycle);
      real to_mw = MW_PER_PJ_CYCLE / 16.0 / cycles;
      real act = real'(b.cmds[0] - a.cmds[0]) * pwr.dram.e_act;
      real rd = real'(b.cmds[1] - a.cmds[1]) * pwr.dram.e_rd;
      real wr = real'(b.cmds[2] - a.cmds[2]) * pwr.dram.e_wr;
      string note = $sformatf(
          "in_force_cycles=%0d at_depth_cycles=%0d refill_mw=%0.1f lost_at_depth_mw=%0.1f bg_mw=%0.1f act_energy_share=%0.3f refreshes=%0d telemetry_mean=%0.1f credit_out=%0d credit_only=%0d other_out=%0d steps:",
          b.force_cycles - a.force_cycles, b.depth_cycles - a.depth_cycles, real'(b.refill - a.refill) * to_mw,
          real'(b.lost - a.lost) * to_mw, (b.bg_pj - a.bg_pj) / cycles * MW_PER_PJ_CYCLE,
          act + rd + wr > 0.0 ? act / (act + rd + wr) : 0.0, b.cmds[3] - a.cmds[3],
          pwr.telem.mean_sent(a.cycle, b.cycle), b.credit_out - a.credit_out, b.credit_only - a.credit_only,
          b.other_out - a.other_out);
      for (int i = a.steps; i < b.steps; i++)
        note = {note, $sformatf(" [M=%0d SP=%0d F=%0d U=%0d est=%0d cmd=%0d]", probe_steps[i].measured,
                                probe_steps[i].setpoint, probe_steps[i].freeze, probe_steps[i].budget,
                                probe_steps[i].est_mw, probe_steps[i].est_cmd_mw)};
      return note;
    endfunction

    // The settling time and the tail of a step from cycle t0, block by block
    task follow_step(longint t0);
      int blocks = (settle_limit + tail) / period;
      longint mark = env.model.credit_left_total();
      bit [31:0] fallbacks, last_fallbacks;
      snap_t edge_mark = snapshot();
      block_held.delete();
      block_budget.delete();
      block_fallbacks.delete();
      block_notes.delete();
      block_edges.delete();
      block_edges.push_back(edge_mark);
      take_apb();
      reg_read(REG_FALLBACK_EVENTS, last_fallbacks);
      main_apb = 1'b0;
      for (int k = 0; k < blocks; k++) begin
        bit [31:0] budget;
        snap_t block_end;
        while (now() < t0 + (k + 1) * period) wait_cycles(1);
        block_end = snapshot();
        block_edges.push_back(block_end);
        block_notes.push_back(block_note(edge_mark, block_end));
        edge_mark = block_end;
        block_held.push_back(env.model.credit_left_total() - mark);
        mark = env.model.credit_left_total();
        take_apb();
        reg_read(REG_LOOP_BUDGET, budget);
        reg_read(REG_FALLBACK_EVENTS, fallbacks);
        main_apb = 1'b0;
        block_budget.push_back(int'(budget[15:0]));
        block_fallbacks.push_back(int'(fallbacks - last_fallbacks));
        last_fallbacks = fallbacks;
      end
    endtask

    // Background and refresh power of every rank of the build, which no budget moves
    function real floor_mw();
      real ranks = real'(NUM_RANKS_TOTAL);
      return ranks * pwr.dram.bg_active * MW_PER_PJ_CYCLE + ranks * pwr.dram.e_ref_ab / 1248.0 * MW_PER_PJ_CYCLE;
    endfunction

    // Uncapped power over the last four periods, and the three limits from it
    task uncapped(output real p0, output int l_hi, output int l_lo, output int l_up);
      real p_floor = floor_mw();
      string spread = "";
      wait_cycles(6 * period);
      p0 = pwr.dram.mean_mw(now() - 4 * period, now());
      for (int k = 4; k > 0; k--)
        spread = {spread, $sformatf(" %0.1f", pwr.dram.mean_mw(now() - k * period, now() - (k - 1) * period))};
      $display("INFO %s uncapped power of the last four periods:%s mW", name, spread);
      l_hi = int'(p_floor + 0.85 * (p0 - p_floor));
      l_lo = int'(p_floor + 0.45 * (p0 - p_floor));
      l_up = int'(p_floor + 0.70 * (p0 - p_floor));
      $display("INFO %s config window=%0d period=%0d kp=0x%0h ki=0x%0h setpoint_step=%0d budget=%0d..%0d safe_budget=%0d credit_depth=%0d budget_step=%0d telemetry_interval=%0d..%0d slew=%0d corrupt_per_mille=%0d pullin_timeout=%0d",
               name, 16 * bucket_len, period, kp, ki, sp_step, budget_min, budget_max, safe_budget, credit_depth,
               budget_step, interval_min, interval_max, slew, corrupt, pullin_timeout);
      $display("INFO %s traffic %s density=%0d req_rate=%0d row_hit=%0d auto_precharge=%0d write=%0d, uncapped=%0.1f mW floor=%0.1f mW limits %0d %0d %0d (%0.3f %0.3f %0.3f of the uncapped power)",
               name, mix, cfg.density, cfg.req_rate, cfg.p_row_hit, cfg.p_ap, cfg.p_write, p0, p_floor, l_hi, l_lo,
               l_up, l_hi / p0, l_lo / p0, l_up / p0);
    endtask

    // The setpoint tracks PWR_LIMIT only while the cap is off, so the limit goes first
    task cap_on(int limit);
      longint at;
      commit_limit(limit, at);
      take_apb();
      reg_write(REG_MODE, 32'h4);
      reg_commit();
      main_apb = 1'b0;
      capped_from = env.commit_cycle + 1;
    endtask

    virtual task body();
      longint t1, t2;
      real p0;
      int l_hi, l_lo, l_up;

      start_pwr();
      program_weights();
      program_loop(20000);
      reg_commit();
      start_telemetry();
      traffic(64'd10_000_000);
      uncapped(p0, l_hi, l_lo, l_up);

      cap_on(l_hi);
      wait_cycles(12 * period);

      commit_limit(l_lo, t1);
      follow_step(t1);
      analyze(0, "down", t1, l_lo, -1);

      commit_limit(l_up, t2);
      follow_step(t2);
      analyze(1, "up", t2, l_up, 1);

      finish_run(p0);
    endtask

    task finish_run(real p0);
      string met = "met";
      bit [31:0] fallbacks;
      int seen_before, seen_after, returns, brief, capped_fallbacks, capped_returns, capped_brief;
      count_switches(0, now() + 1, seen_before, returns, brief);
      take_apb();
      reg_read(REG_FALLBACK_EVENTS, fallbacks);
      main_apb = 1'b0;
      count_switches(0, now() + 1, seen_after, returns, brief);
      count_switches(capped_from, now() + 1, capped_fallbacks, capped_returns, capped_brief, 1'b1);
      $display("INFO %s telemetry samples=%0d corrupted=%0d (status %0d, range %0d, high %0d, low %0d, stuck %0d in %0d runs) fallbacks=%0d",
               name, pwr.telem.n_samples, pwr.telem.n_corrupt, pwr.telem.n_kind[SMP_STATUS],
               pwr.telem.n_kind[SMP_RANGE], pwr.telem.n_kind[SMP_HIGH], pwr.telem.n_kind[SMP_LOW],
               pwr.telem.n_kind[SMP_STUCK], pwr.telem.n_runs, fallbacks);
      $display("MEASURED pwr_cap_switches capped_from=%0d fallbacks=%0d returns=%0d within_one_period=%0d (whole run: fallbacks=%0d returns=%0d within_one_period=%0d)",
               capped_from, capped_fallbacks, capped_returns, capped_brief, seen_after, returns, brief);
      if (corrupt > 0 && pwr.telem.n_corrupt * 1000 < pwr.telem.n_samples * (corrupt - 20))
        fail("fewer corrupted samples than programmed");
      if (int'(fallbacks) < seen_before || int'(fallbacks) > seen_after)
        fail($sformatf("FALLBACK_EVENTS reads %0d, but the source probe saw %0d fallbacks", fallbacks, seen_after));
      if (corrupt > 0 && capped_brief == 0)
        fail("no fallback and return within one estimation period under the cap, so the runs of identical samples never reached BAD_RUN");
      check_mix();
      env.stop = 1'b1;
      wait_traffic();
      check_model();
      foreach (step_run[i]) if (step_run[i] && !step_met[i]) met = "missed";
      $display("SUMMARY pwr_cap_figures test=%s seed=%0d traffic=%s corrupt_pct=%0d period=%0d setpoint_step=%0d uncapped_mw=%0.1f%s%s fallbacks=%0d returns=%0d within_one_period=%0d target=%s",
               name, seed, mix, corrupt / 10, period, sp_step, p0, figures(0, "down"), figures(1, "up"),
               capped_fallbacks, capped_returns, capped_brief, met);
    endtask

    function string figures(int index, string label);
      if (!step_run[index]) return "";
      return $sformatf(" %s_limit=%0d %s_settling_cycles=%0d %s_overshoot_pct=%0.2f %s_worst_after_settling_pct=%0.2f",
                       label, step_limit[index], label, step_settling[index], label, 100.0 * step_overshoot[index],
                       label, 100.0 * step_worst[index]);
    endfunction

    // Each mix must be the traffic it claims on every subchannel
    virtual function void check_mix();
      for (int s = 0; s < NUM_SUBCH; s++) begin
        longint act = pwr.dram.sub_cmds[s][int'(CLS_ACT)], rd = pwr.dram.sub_cmds[s][int'(CLS_RD)];
        longint wr = pwr.dram.sub_cmds[s][int'(CLS_WR)];
        longint total = act + rd + wr;
        bit ok;
        $display("INFO %s subchannel %0d passed act=%0d rd=%0d wr=%0d", name, s, act, rd, wr);
        case (mix)
          "mixed": ok = act * 10 >= total && rd * 10 >= total && wr * 10 >= total;
          "acts": ok = act * 5 >= total * 2 && wr * 10 >= total && act * 10 >= (rd + wr) * 8;
          default: ok = wr == 0 && act * 4 < rd * 3;
        endcase
        if (total == 0 || !ok)
          fail($sformatf("subchannel %0d is not the %s traffic of this test: act=%0d rd=%0d wr=%0d", s, mix, act,
                         rd, wr));
      end
    endfunction

    // Mean power per estimation period from the commit: settling to 3 %, worst error after it,
    // and the excursion past the new limit in the direction of the step
    function void analyze(int index, string label, longint t0, int limit, int dir);
      int blocks = (settle_limit + tail) / period;
      int settled = -1;
      real worst = 0.0, over = 0.0;
      real avg[];
      avg = new[blocks];
      for (int k = 0; k < blocks; k++) avg[k] = pwr.dram.mean_mw(t0 + k * period, t0 + (k + 1) * period);
      for (int k = blocks - 1; k >= 0; k--) begin
        if (abs_real(avg[k] - limit) > band * limit) break;
        settled = k;
      end
      if (settled >= 0) begin
        for (int k = settled; k < blocks; k++) begin
          real e = abs_real(avg[k] - limit) / limit;
          if (e > worst) worst = e;
        end
      end
      for (int k = 0; k < blocks; k++) begin
        real x = dir * (avg[k] - limit) / limit;
        if (x > over) over = x;
      end
      for (int k = 0; k < blocks; k++) begin
        $display("INFO %s %s block %0d from cycle %0d mean=%0.1f mW limit=%0d credit_leave_outs=%0d loop_budget_at_end=%0d fallbacks=%0d",
                 name, label, k, t0 + k * period, avg[k], limit, k < block_held.size() ? block_held[k] : -1,
                 k < block_budget.size() ? block_budget[k] : -1, k < block_fallbacks.size() ? block_fallbacks[k] : -1);
        if (k < block_notes.size()) $display("INFO %s %s block %0d %s", name, label, k, block_notes[k]);
      end

      step_run[index] = 1'b1;
      step_limit[index] = limit;
      step_settling[index] = settled < 0 ? -1 : (settled + 1) * period;
      step_overshoot[index] = over;
      step_worst[index] = settled < 0 ? -1.0 : worst;
      step_met[index] = settled >= 0 && (settled + 1) * period <= settle_limit && over < overshoot_limit;
      $display("MEASURED pwr_cap_%s limit=%0d settling_cycles=%0d worst_error_after_settling_pct=%0.2f overshoot_pct=%0.2f",
               label, limit, step_settling[index], 100.0 * step_worst[index], 100.0 * over);
      $display("INFO %s %s last half: DRAM model mean %0.1f mW, telemetry samples mean %0.1f mW, limit %0d", name, label,
               pwr.dram.mean_mw(t0 + blocks / 2 * period, t0 + blocks * period),
               pwr.telem.mean_sent(t0 + blocks / 2 * period, t0 + blocks * period), limit);
      if (settled < 0 || (settled + 1) * period > settle_limit)
        fail($sformatf("step %s to %0d mW from cycle %0d: mean power per period not within 3%% within %0d cycles (settled %0d)",
                       label, limit, t0, settle_limit, step_settling[index]));
      if (over >= overshoot_limit)
        fail($sformatf("step %s to %0d mW from cycle %0d: overshoot %0.2f%%", label, limit, t0, 100.0 * over));
    endfunction
  endclass

  // POWER CAP WITH A LULL IN EVERY PERIOD
  // No offers for a stretch of every estimation period, so the credit fills to its cap and sits
  // there, while it still withholds commands in the rest of the period. A step up must settle as
  // without the lull. A loop that froze its integrator whenever the credit reached its depth would
  // stay near the lower limit.
  class test_pwr_cap_lull extends test_pwr_cap;
    int lull_len = 1024;
    bit lull_on, measuring;
    longint lulls, lulls_at_depth, level_reads;
    longint held_per_gap[$];

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      mix = "mixed";
      super.configure();
      void'($value$plusargs("lull=%d", lull_len));
    endfunction

    // Both schedulers pause together; commands in flight still get their responses
    task lulls_every_period();
      longint next_at = now() + period;
      longint held_mark = env.model.credit_left_total();
      while (lull_on) begin
        bit at_depth = 1'b0;
        longint end_at, last_level = -1;
        while (lull_on && now() < next_at) wait_cycles(1);
        if (!lull_on) break;
        held_per_gap.push_back(env.model.credit_left_total() - held_mark);
        foreach (env.sched[s]) env.sched[s].enabled = 1'b0;
        end_at = now() + lull_len;
        wait_cycles(lull_len / 2);
        while (now() < end_at - 16) begin
          bit [31:0] level;
          if (!main_apb && !env.stop) begin
            lull_apb = 1'b1;
            reg_read(REG_CREDIT_LEVEL, level);
            lull_apb = 1'b0;
            level_reads++;
            // With nothing passing, a credit that reads the same twice is held at its cap
            if (longint'(level) == last_level && int'(level) >= credit_depth) at_depth = 1'b1;
            last_level = longint'(level);
          end
          wait_cycles(32);
        end
        while (now() < end_at) wait_cycles(1);
        if (measuring) begin
          lulls++;
          lulls_at_depth += at_depth;
        end
        held_mark = env.model.credit_left_total();
        if (!env.stop) foreach (env.sched[s]) env.sched[s].enabled = 1'b1;
        next_at += period;
      end
    endtask

    virtual task body();
      longint t2;
      real p0;
      int l_hi, l_lo, l_up, first_gap;
      longint fewest = -1;

      start_pwr();
      program_weights();
      program_loop(20000);
      reg_commit();
      start_telemetry();
      traffic(64'd10_000_000);
      lull_on = 1'b1;
      fork
        lulls_every_period();
      join_none
      uncapped(p0, l_hi, l_lo, l_up);

      cap_on(l_lo);
      wait_cycles(12 * period);

      first_gap = held_per_gap.size();
      measuring = 1'b1;
      commit_limit(l_up, t2);
      follow_step(t2);
      analyze(1, "up", t2, l_up, 1);
      lull_on = 1'b0;
      wait_cycles(lull_len + 2);

      // the credit must withhold something between every two lulls, or the rule freezes the step
      for (int i = first_gap; i < held_per_gap.size(); i++)
        if (fewest < 0 || held_per_gap[i] < fewest) fewest = held_per_gap[i];
      $display("MEASURED pwr_cap_lull lull_cycles=%0d lulls=%0d lulls_with_credit_at_cap=%0d level_reads=%0d fewest_credit_leave_outs_between_lulls_after_step=%0d",
               lull_len, lulls, lulls_at_depth, level_reads, fewest);
      if (lulls == 0 || lulls_at_depth * 10 < lulls * 9)
        fail($sformatf("CREDIT_LEVEL held at its cap (at least the depth of %0d pJ) in only %0d of %0d lulls",
                       credit_depth, lulls_at_depth, lulls));
      if (fewest <= 0) fail("the credit withheld nothing between two lulls after the step, so the lull freezes the step");
      finish_run(p0);
    endtask
  endclass

  // POWER CAP UNDER A STATIC RANK BUDGET THAT WITHHOLDS MORE THAN THE CREDIT
  // The lower half of the ranks of each subchannel may pass only a few activates per window, so
  // their replayed activates give the rank budget more leave-outs than the credit in periods near
  // the limit, while the credit binds the upper half. A loop that froze its integrator whenever
  // other throttles withheld more than the credit would stall short of the limit after the step up.
  class test_pwr_cap_rank extends test_pwr_cap;
    int rank_limit = 4, limited_ranks = NUM_RANKS / 2;
    int low_pct = 50, high_pct = 90;  // limits as a share of the power above the floor

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      mix = "mixed";
      super.configure();
      void'($value$plusargs("rank_limit=%d", rank_limit));
      void'($value$plusargs("limited_ranks=%d", limited_ranks));
      void'($value$plusargs("low_pct=%d", low_pct));
      void'($value$plusargs("high_pct=%d", high_pct));
    endfunction

    virtual task body();
      longint t2, at;
      real p0;
      int l_hi, l_lo, l_up, outweighed = 0, credit_free = 0;

      start_pwr();
      program_weights();
      program_loop(20000);
      for (int s = 0; s < NUM_SUBCH; s++)
        for (int r = 0; r < limited_ranks && r < NUM_RANKS; r++)
          reg_write(REG_RANK_ACT_LIMIT0 + 12'(4 * (4 * s + r)), 32'(rank_limit));
      reg_write(REG_MODE, 32'h1);
      reg_commit();
      start_telemetry();
      traffic(64'd10_000_000);
      uncapped(p0, l_hi, l_lo, l_up);

      // The step ends close to the uncapped power, where the credit withholds little
      l_lo = int'(floor_mw() + real'(low_pct) / 100.0 * (p0 - floor_mw()));
      l_up = int'(floor_mw() + real'(high_pct) / 100.0 * (p0 - floor_mw()));
      $display("INFO %s rank budget %0d activates per window on %0d ranks of each subchannel, limits %0d and %0d mW",
               name, rank_limit, limited_ranks, l_lo, l_up);
      commit_limit(l_lo, at);
      reg_write(REG_MODE, 32'h5);
      reg_commit();
      wait_cycles(12 * period);

      commit_limit(l_up, t2);
      follow_step(t2);

      // the old freeze rule holds the integrator in a block where the rank budget's leave-outs
      // outnumber the credit's, and the new one only where the credit alone withheld nothing
      for (int k = 1; k < block_edges.size(); k++) begin
        snap_t a = block_edges[k-1], b = block_edges[k];
        if (b.other_out - a.other_out > b.credit_out - a.credit_out) outweighed++;
        if (b.credit_only == a.credit_only) credit_free++;
      end
      $display("MEASURED pwr_cap_rank rank_limit=%0d blocks=%0d blocks_other_above_credit=%0d blocks_without_credit_only_leave_outs=%0d",
               rank_limit, block_edges.size() - 1, outweighed, credit_free);
      if (outweighed * 4 < block_edges.size() - 1)
        fail($sformatf("the rank budget withheld more than the credit in only %0d of %0d blocks, so the test does not tell the freeze rules apart",
                       outweighed, block_edges.size() - 1));
      analyze(1, "up", t2, l_up, 1);
      finish_run(p0);
    endtask
  endclass

  // FALLBACK: telemetry loss to the estimator, for a dropout and for a bad run
  class test_pwr_fallback extends tq_pwr_test;
    int stale, bad_run, good_run;
    longint fallbacks;
    int worst_drop = -100000, worst_bad = -100000;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      inexact();
      cfg.density = 3;
      cfg.req_rate = 60;
      cfg.p_row_hit = 50;
    endfunction

    virtual task body();
      bit [31:0] fb_before, fb_after;
      start_pwr();
      traffic(64'd10_000_000);
      reg_write(REG_WINDOW, 32'd16);
      reg_write(REG_EST_PERIOD, 32'd1024);
      reg_write(REG_MODE, 32'h4);
      pwr.telem.interval_min = 64;
      pwr.telem.interval_max = 160;
      pwr.telem.enabled = 1'b1;
      reg_commit();
      wait_estimate();
      reg_read(REG_FALLBACK_EVENTS, fb_before);
      for (int round = 0; round < 3; round++) begin
        stale = $urandom_range(1500, 400);
        bad_run = $urandom_range(6, 2);
        good_run = $urandom_range(10, 2);
        reg_write(REG_PT_TIMING, {8'd0, 8'd16, 16'(stale)});
        reg_write(REG_PT_RUNS, {16'd0, 8'(good_run), 8'(bad_run)});
        reg_commit();
        $display("INFO %s round %0d STALE=%0d BAD_RUN=%0d GOOD_RUN=%0d", name, round, stale, bad_run, good_run);
        to_telemetry();
        dropout();
        to_telemetry();
        bad_samples();
      end
      to_telemetry();
      reg_read(REG_FALLBACK_EVENTS, fb_after);
      $display("MEASURED fallback_dropout irq_o_after_last_strobe=STALE%s%0d cycles (bound STALE+16)",
               worst_drop < 0 ? "" : "+", worst_drop);
      $display("MEASURED fallback_bad_run irq_o_after_strobe_completing_the_bad_run=%0d cycles (bound STALE+16)",
               worst_bad);
      if (fb_after - fb_before != 32'(fallbacks))
        fail($sformatf("FALLBACK_EVENTS rose by %0d, expected %0d", fb_after - fb_before, fallbacks));
      env.stop = 1'b1;
      wait_traffic();
    endtask

    // The estimator is usable from its first period, and EST_POWER reads 0 until then
    task wait_estimate();
      bit [31:0] est;
      longint stop_at = now() + 4 * 1024 + 200;
      do begin
        reg_read(REG_EST_POWER, est);
        wait_cycles(16);
      end while (est[15:0] == 0 && now() < stop_at);
      if (est[15:0] == 0) fail("EST_POWER still reads 0 after four estimation periods");
    endtask

    task to_telemetry();
      longint seen;
      wait_status("PWR_SRC telemetry", 32'hC, 32'h0, 8000, seen);
      reg_write(REG_INT_STATUS, 32'h3FF);
      reg_write(REG_INT_ENABLE, 32'h1 << INT_FALLBACK);
      wait_cycles(8);
    endtask

    // Poll STATUS.PWR_SRC and watch irq_o for the fallback; the source changes in cycle `due`
    task expect_fallback(string label, longint from, longint due, longint bound_from, output int latency);
      longint seen, irq;
      wait_status({label, " PWR_SRC estimator"}, 32'hC, 32'h4, stale + 4000, seen);
      wait_cycles(8);

      // the COMMIT_DONE rise of the last commit can fall after the reference strobe
      irq = pwr.irq_rise_after(from > env.commit_cycle + 1 ? from : env.commit_cycle + 2);
      latency = irq < 0 ? 1 << 30 : int'(irq - bound_from);
      $display("INFO %s %s: source change due %0d, irq_o rose %0d, STATUS polled %0d, %0d cycles from the reference strobe",
               name, label, due, irq, seen, latency);
      if (irq < 0) begin
        bit [31:0] cause, enable;
        reg_read(REG_INT_STATUS, cause);
        reg_read(REG_INT_ENABLE, enable);
        fail($sformatf("%s: irq_o never rose for FALLBACK (INT_STATUS=%h INT_ENABLE=%h irq_o=%b, last rise %0d)",
                       label, cause, enable, vif.irq, pwr.irq_rises.size() > 0 ? pwr.irq_rises[$] : -1));
      end
      else if (irq != due + 2)
        fail($sformatf("%s: irq_o rose in cycle %0d, expected %0d (two cycles after the source change in %0d)",
                       label, irq, due + 2, due));
      if (seen >= 0 && seen - bound_from > stale + 16 + 4)
        fail($sformatf("%s: STATUS.PWR_SRC showed the estimator %0d cycles after the reference strobe", label,
                       seen - bound_from));
      if (latency > stale + 16)
        fail($sformatf("%s: fallback %0d cycles after the reference strobe, bound %0d", label, latency, stale + 16));
      reg_write(REG_INT_ENABLE, 32'h0);
      fallbacks++;
    endtask

    task dropout();
      longint last;
      int latency;
      wait_cycles($urandom_range(200, 1));
      pwr.telem.drop_for(now(), stale + 1500);
      last = pwr.telem.last_strobe;
      expect_fallback("dropout", last, last + stale + 2, last, latency);
      if (latency - stale > worst_drop) worst_drop = latency - stale;
    endtask

    task bad_samples();
      int latency;
      longint first, nth;
      pwr.telem.clear_record();
      pwr.telem.force_bad = bad_run + 2;
      while (pwr.telem.bad_in_row < bad_run) wait_cycles(1);
      first = pwr.telem.first_bad;
      nth = pwr.telem.bad_run_strobe[bad_run];
      expect_fallback("bad run", first, nth + 2, nth, latency);
      if (latency > worst_bad) worst_bad = latency;
      $display("INFO %s bad run: first bad strobe %0d, strobe %0d of the run %0d", name, first, bad_run, nth);
    endtask
  endclass

  // THERMAL: steps with hysteresis, the thermal throttle and temperature loss
  class test_pwr_thermal extends tq_pwr_test;
    int safe_step;
    int tt_stale = 3000;
    longint reads, read_errors;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      inexact();
      cfg.density = 4;
      cfg.p_full = 70;
      cfg.req_rate = 100;
      cfg.p_row_hit = 0;
      cfg.p_ap = 100;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
    endfunction

    virtual task body();
      start_pwr();
      pwr.sync_hot = 1'b1;
      safe_step = (seed % 4) + 1;
      pwr.therm.safe_step = safe_step;
      pwr.therm.stale = tt_stale;
      reg_write(REG_THERM_CFG, {13'd0, 3'(safe_step), 16'h0020});
      reg_write(REG_TT_TIMING, {8'd0, 8'd255, 16'(tt_stale)});
      reg_write(REG_STARVE_BOUND, 32'hFFFF);
      reg_write(REG_MODE, 32'h8);
      reg_commit();
      foreach (pwr.temp.steer[d]) begin
        pwr.temp.temp_c[d] = 70.0;
        pwr.temp.steer_to(d, 70.0, 1.0);
      end
      pwr.temp.enabled = 1'b1;
      traffic(64'd10_000_000);

      // both DIMMs known and at step 0
      follow(3000);
      expect_steps(0, 0);

      // DIMM 0 climbs through every threshold, DIMM 1 sits above 85 C
      move(0, 97.0, 3.0, 1, 84.0, 3.0);
      expect_steps(4, 1);
      move(0, 97.0, 3.0, 1, 86.0, 2.0);
      expect_steps(4, 2);
      throttle_check();

      // hysteresis: 83.5 C stays in step 2, 82.5 C falls to step 1
      move(0, 83.5, 4.0, 1, 84.0, 2.0);
      expect_steps(2, 2);
      move(0, 82.5, 2.0, 1, 83.4, 2.0);
      expect_steps(1, 2);
      move(0, 76.0, 4.0, 1, 82.0, 2.0);
      expect_steps(0, 1);

      // temperature loss and recovery, by silence and by a bad status run
      loss(1, 1'b0);
      loss(0, 1'b1);

      $display("MEASURED thermal_status_reads=%0d mismatches=%0d samples=%0d rejected=%0d clamped=%0d", reads,
               read_errors, pwr.therm.n_samples, pwr.therm.n_rejected, pwr.therm.n_clamped);
      if (reads < 100) fail("too few STATUS reads");
      env.stop = 1'b1;
      wait_traffic();
    endtask

    // Poll STATUS for a while and compare every step read with the prediction
    task follow(int cycles);
      bit [31:0] st;
      longint stop_at = now() + cycles;
      while (now() < stop_at) begin
        longint a = now();
        read_status(st);
        reads++;
        for (int d = 0; d < NUM_DIMMS; d++) begin
          int got = d == 0 ? int'(st[10:8]) : int'(st[14:12]);
          if (!pwr.therm.seen_between(d, got, a - 1, now() + 1)) begin
            read_errors++;
            if (read_errors <= 10)
              fail($sformatf("STATUS read at cycle %0d shows step %0d for DIMM %0d, predicted %0d", now(), got,
                             d, pwr.therm.step[d]));
          end
          if (!pwr.therm.lost_between(d, st[4+d], a - 1, now() + 1)) begin
            read_errors++;
            if (read_errors <= 10)
              fail($sformatf("STATUS read at cycle %0d shows TEMP_LOST[%0d]=%0b, predicted %0b", now(), d,
                             st[4+d], pwr.therm.lost_now[d]));
          end
        end
        wait_cycles($urandom_range(40, 1));
      end
    endtask

    task move(int d0, real t0, real rate0, int d1, real t1, real rate1);
      pwr.temp.steer_to(d0, t0, rate0);
      pwr.temp.steer_to(d1, t1, rate1);
      while (abs_real(pwr.temp.temp_c[d0] - t0) > 0.01 || abs_real(pwr.temp.temp_c[d1] - t1) > 0.01) follow(500);
      follow(2000);
    endtask

    task expect_steps(int k0, int k1);
      $display("INFO %s at %0.1f C and %0.1f C predicted steps %0d %0d", name, pwr.temp.temp_c[0],
               pwr.temp.temp_c[1], pwr.therm.step[0], pwr.therm.step[1]);
      if (pwr.therm.step[0] != k0 || pwr.therm.step[1] != k1)
        fail($sformatf("temperature profile reached steps %0d %0d, intended %0d %0d", pwr.therm.step[0],
                       pwr.therm.step[1], k0, k1));
    endtask

    // At step 4 of DIMM 0 its ranks may pass THERM_ACT_LIMIT3 (64) activates per window
    task throttle_check();
      longint a0[NUM_SUBCH][NUM_RANKS], a1[NUM_SUBCH][NUM_RANKS];
      int span = 8192;
      int limit = (span / 1024) * 64 + 64;
      longint busiest = 0;
      foreach (a0[s, r]) a0[s][r] = pwr.rank_acts[s][r];
      follow(span);
      foreach (a1[s, r]) begin
        a1[s][r] = pwr.rank_acts[s][r] - a0[s][r];
        $display("INFO %s step %0d/%0d: rank %0d.%0d passed %0d activates in %0d cycles", name,
                 pwr.therm.step[0], pwr.therm.step[1], s, r, a1[s][r], span);
        if (r >= RANKS_PER_DIMM && a1[s][r] > busiest) busiest = a1[s][r];
      end
      for (int s = 0; s < NUM_SUBCH; s++)
        for (int r = 0; r < RANKS_PER_DIMM; r++)
          if (a1[s][r] > limit)
            fail($sformatf("rank %0d.%0d passed %0d activates in %0d cycles at step 4, limit %0d", s, r,
                           a1[s][r], span, limit));
      $display("MEASURED thermal_step4_acts_per_window max_dimm0=%0.1f busiest_dimm1=%0.1f limit=64", 
               real'(max_acts(a1, 0)) * 1024.0 / span, real'(busiest) * 1024.0 / span);
      if (busiest <= limit) fail("the ranks of DIMM 1 did not exceed the step 4 limit, so the throttle check proves nothing");
    endtask

    function longint max_acts(longint a[NUM_SUBCH][NUM_RANKS], int dimm);
      longint m = 0;
      foreach (a[s, r]) if (r / RANKS_PER_DIMM == dimm && a[s][r] > m) m = a[s][r];
      return m;
    endfunction

    // The DIMM goes to SAFE_STEP within STALE + 16 cycles of its last sample, or after BAD_RUN
    // bad samples, and comes back after GOOD_RUN good ones
    task loss(int d, bit by_status);
      bit [31:0] st;
      longint from, seen = -1, limit;
      if (by_status) begin
        pwr.temp.bad[d] = 1'b1;
        from = now();
        limit = from + 8 * 2 * pwr.temp.interval;
      end else begin
        pwr.temp.silent[d] = 1'b1;
        from = pwr.temp.last_strobe[d];
        limit = from + tt_stale + 16;
      end
      while (now() < limit + 200 && seen < 0) begin
        read_status(st);
        if (st[4+d] && int'(d == 0 ? st[10:8] : st[14:12]) == safe_step) seen = now();
      end
      if (by_status)
        $display("MEASURED thermal_loss_bad_status dimm=%0d safe_step_after_cycles=%0d from the first bad sample", d,
                 seen < 0 ? -1 : seen - from);
      else
        $display("MEASURED thermal_loss_silence dimm=%0d safe_step_after_cycles=%0d from the last sample (STALE=%0d)", d,
                 seen < 0 ? -1 : seen - from, tt_stale);
      if (seen < 0 || seen > limit + 4)
        fail($sformatf("DIMM %0d not at SAFE_STEP %0d with TEMP_LOST by cycle %0d (seen %0d)", d, safe_step, limit, seen));
      if (!by_status && seen >= 0 && seen < from + tt_stale)
        fail($sformatf("DIMM %0d lost after %0d quiet cycles, before STALE %0d", d, seen - from, tt_stale));
      follow(500);
      pwr.temp.bad[d] = 1'b0;
      pwr.temp.silent[d] = 1'b0;
      follow(3000);
      if (pwr.therm.lost_now[d]) fail($sformatf("DIMM %0d did not recover", d));
    endtask
  endclass

  // CORNER: power cap to emergency while refresh sits at its postponement limit
  class test_pwr_corner_ref extends test_pwr_emergency;
    test_pwr_cap cap;
    int urgent_seen;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      inexact();
      credit_only = 1'b1;
      cfg.density = 4;
      cfg.p_full = 80;
      cfg.p_idle = 0;
      cfg.req_rate = 100;
      cfg.p_row_hit = 40;
      cfg.p_ap = 40;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
      cfg.ref_lazy = 1;
      cfg.p_refsb = 50;
    endfunction

    virtual task body();
      real p0;
      start_pwr();
      pwr.log_acts = 1'b1;
      pwr.bucket_len = 16;
      cap = new(name, vif, avif, seed);
      cap.env = env;
      cap.apb = apb;
      cap.regs = regs;
      cap.pwr = pwr;
      cap.program_weights();
      cap.program_loop(20000);
      reg_commit();
      cap.start_telemetry();
      traffic(64'd10_000_000);
      wait_cycles(8192);
      p0 = pwr.dram.mean_mw(now() - 6000, now());
      reg_write(REG_PWR_LIMIT, 32'(int'(0.85 * p0)));
      reg_commit();
      reg_write(REG_MODE, 32'h4);
      reg_commit();
      wait_cycles(8192);
      $display("INFO %s power cap at %0d mW, uncapped %0.1f mW", name, int'(0.85 * p0), p0);

      for (int t = 0; t < 8; t++) begin
        if (t % 4 == 0) program_emergency(t / 4 == 0 ? 4 : 2);
        wait_urgent();
        trial($urandom_range(400, 150));
      end
      env.stop = 1'b1;
      wait_traffic();
      errors += cap.errors;
      $display("MEASURED corner_ref max_debt=%0d urgent_at_pin=%0d of %0d", env.dram.max_debt, urgent_seen, tried);
      if (urgent_seen == 0) fail("no emergency was raised while a rank was urgent");
      report();
      check_model();
    endtask

    // Raise the pin while some rank is at its postponement limit
    task wait_urgent();
      longint stop_at = now() + 4 * 1248;
      while (now() < stop_at && cvif_urgent() == 0) wait_cycles(1);
      if (cvif_urgent() != 0) urgent_seen++;
    endtask

    function int cvif_urgent();
      return int'(vif.hint_urgent != '0);
    endfunction
  endclass

  // CORNER: telemetry stuck at full scale, then recovering
  class test_pwr_corner_stuck extends test_pwr_cap;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      corrupt = 0;
    endfunction

    virtual task body();
      bit [31:0] stuck0, stuck1, fb0, fb1;
      longint seen, back;
      real p0;
      int limit;
      real worst = -1.0, baseline = -1.0;
      longint worst_at = -1;
      int periods = 0;
      string target;

      start_pwr();
      program_weights();
      program_loop(20000);
      reg_write(REG_PT_RANGE, {16'hFFFF, 16'd0});
      reg_commit();
      start_telemetry();
      traffic(64'd10_000_000);
      wait_cycles(6 * period);
      p0 = pwr.dram.mean_mw(now() - 4 * period, now());
      limit = int'(0.75 * p0);
      reg_write(REG_PWR_LIMIT, 32'(limit));
      reg_commit();
      reg_write(REG_MODE, 32'h4);
      reg_commit();

      // the loop may take up to 64,000 cycles to settle, so the event starts after that
      wait_cycles(36 * period);
      wait_status("PWR_SRC telemetry", 32'hC, 32'h0, 4000, seen);

      for (longint t = now() - 12 * period; t + period <= now(); t += period) begin
        real e = (pwr.dram.mean_mw(t, t + period) - limit) / limit;
        if (e > baseline) baseline = e;
      end
      reg_read(REG_PT_REJECT0 + 12'd12, stuck0);
      reg_read(REG_FALLBACK_EVENTS, fb0);
      pwr.telem.stuck_value = 16'hFFFF;
      pwr.telem.force_stuck = 24;
      wait_status("PWR_SRC estimator", 32'hC, 32'h4, 24 * 100 + 4000, seen);
      $display("INFO %s stuck at full scale from cycle %0d, estimator from cycle %0d", name, pwr.telem.last_good, seen);
      while (pwr.telem.force_stuck > 0) wait_cycles(16);
      wait_status("PWR_SRC telemetry again", 32'hC, 32'h0, 8000, back);
      reg_read(REG_PT_REJECT0 + 12'd12, stuck1);
      reg_read(REG_FALLBACK_EVENTS, fb1);

      // every period after the return is judged against the limit itself
      wait_cycles(12 * period);
      for (longint t = back; t + period <= now(); t += period) begin
        real e = (pwr.dram.mean_mw(t, t + period) - limit) / limit;
        $display("INFO %s period from cycle %0d mean=%0.1f mW limit=%0d", name, t, pwr.dram.mean_mw(t, t + period),
                 limit);
        periods++;
        if (e > worst) begin
          worst = e;
          worst_at = t;
        end
      end
      target = worst < overshoot_limit && periods >= 8 ? "met" : "missed";
      $display("MEASURED corner_stuck limit=%0d stuck_rejections=%0d fallbacks=%0d return_cycle=%0d worst_period_above_limit_after_return_pct=%0.2f before_event_pct=%0.2f",
               limit, stuck1 - stuck0, fb1 - fb0, back, 100.0 * worst, 100.0 * baseline);
      $display("SUMMARY pwr_corner_stuck_figures test=%s seed=%0d limit=%0d return_cycle=%0d periods_after_return=%0d worst_period_above_limit_pct=%0.2f worst_period_from_cycle=%0d before_event_pct=%0.2f target=%s",
               name, seed, limit, back, periods, 100.0 * worst, worst_at, 100.0 * baseline, target);
      if (stuck1 - stuck0 < 24 - 16) fail($sformatf("only %0d samples rejected as stuck", stuck1 - stuck0));
      if (fb1 - fb0 != 1) fail($sformatf("FALLBACK_EVENTS rose by %0d, expected 1", fb1 - fb0));
      if (periods < 8) fail($sformatf("only %0d periods after the return were measured", periods));
      if (worst >= overshoot_limit)
        fail($sformatf("the period from cycle %0d after the return to telemetry ran %0.2f%% above the limit of %0d mW, bound %0.0f%%",
                       worst_at, 100.0 * worst, limit, 100.0 * overshoot_limit));
      env.stop = 1'b1;
      wait_traffic();
      check_model();
    endtask
  endclass

  // POWER-DOWN HINTS: idle ranks under a cap, seen by the scheduler and in the energy figures
  class test_pwr_pd_hint extends tq_pwr_test;
    int pd_idle;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      inexact();
      cfg.density = 3;
      cfg.req_rate = 60;
      cfg.rank_mask = (1 << RANKS_PER_DIMM) - 1;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
      cfg.p_mode = 0;
    endfunction

    virtual task body();
      longint a0, a1, b0, b1, cap_on, checked_a, checked_b, bad;
      longint pd_a[NUM_SUBCH][NUM_RANKS], pd_b[NUM_SUBCH][NUM_RANKS], rises_a, rises_b, pde_b;
      real e_a, e_b;
      bit [31:0] est;
      start_pwr();
      tq_sched::hint_vif = vif;  // the scheduler answers the hints at the ports
      pd_idle = $urandom_range(300, 64);
      reg_write(REG_PD_IDLE, 32'(pd_idle));
      reg_write(REG_WINDOW, 32'd16);
      reg_write(REG_EST_PERIOD, 32'd4096);
      reg_commit();
      traffic(64'd10_000_000);

      // no cap: no hint at all
      wait_cycles(500);
      a0 = now();
      foreach (pd_a[s, r]) pd_a[s][r] = pwr.dram.rank_cycles(s, r, PS_PD);
      rises_a = total_rises();
      wait_cycles(8000);
      a1 = now();
      rises_a = total_rises() - rises_a;
      e_a = idle_rank_mw(a0, a1, pd_a);

      // power cap that does not bind
      reg_write(REG_MODE, 32'h4);
      reg_commit();
      cap_on = env.commit_cycle + 1;
      b0 = now();
      foreach (pd_b[s, r]) pd_b[s][r] = pwr.dram.rank_cycles(s, r, PS_PD);
      rises_b = total_rises();
      pde_b = total_pde();
      wait_cycles(12000);
      b1 = now();
      rises_b = total_rises() - rises_b;
      pde_b = total_pde() - pde_b;
      e_b = idle_rank_mw(b0, b1, pd_b);
      reg_read(REG_EST_POWER, est);

      bad = pwr.verify_pd(a0, a1, -1, pd_idle, checked_a);
      bad += pwr.verify_pd(b0 + 8, b1, cap_on, pd_idle, checked_b);
      $display("MEASURED pd_hint pd_idle=%0d hint_rises_no_cap=%0d hint_rises_cap=%0d pde_after_hint=%0d idle_rank_bg_mw_no_cap=%0.1f cap=%0.1f hint_cycles_checked=%0d mismatches=%0d",
               pd_idle, rises_a, rises_b, pde_b, e_a, e_b, checked_a + checked_b, bad);
      $display("MEASURED pd_hint est_power=%0d dram_model_last_4096=%0.1f", est[15:0],
               pwr.dram.mean_mw(now() - 4096, now()));
      if (bad > 0) fail($sformatf("%0d cycles of hint_powerdown differ from the rule", bad));
      if (rises_a != 0) fail("power-down hints with no cap");
      if (rises_b == 0) fail("no power-down hint for the idle ranks under a cap");
      if (pde_b == 0) fail("the scheduler answered no hint with a power-down entry");
      if (pde_b > 0 && e_b >= e_a) fail("the idle ranks used no less background power with the hints");
      env.stop = 1'b1;
      wait_traffic();
    endtask

    function longint total_rises();
      longint n = 0;
      foreach (pwr.pd_rises[s, r]) n += pwr.pd_rises[s][r];
      return n;
    endfunction

    function longint total_pde();
      longint n = 0;
      foreach (pwr.dram.pde_count[s, r]) if (r >= RANKS_PER_DIMM) n += pwr.dram.pde_count[s][r];
      return n;
    endfunction

    // Background power of the ranks of DIMM 1, from their cycles in each state since a mark
    function real idle_rank_mw(longint from, longint to, longint pd_mark[NUM_SUBCH][NUM_RANKS]);
      real ranks = real'(NUM_SUBCH * (NUM_RANKS - RANKS_PER_DIMM));
      real pd = 0.0;
      foreach (pd_mark[s, r])
        if (r >= RANKS_PER_DIMM) pd += real'(pwr.dram.rank_cycles(s, r, PS_PD) - pd_mark[s][r]);
      pd = pd / real'(to - from);
      return (pd * pwr.dram.bg_pd + (ranks - pd) * pwr.dram.bg_active) * MW_PER_PJ_CYCLE;
    endfunction
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_pwr_emergency t1;
    test_pwr_cap t2;
    test_pwr_fallback t3;
    test_pwr_thermal t4;
    test_pwr_corner_ref t5;
    test_pwr_corner_stuck t6;
    test_pwr_pd_hint t7;
    test_pwr_cap_lull t8;
    test_pwr_cap_rank t9;
    case (name)
      "pwr_emergency": begin t1 = new(name, vif, avif, seed); return t1; end
      "pwr_cap_reads_clean", "pwr_cap_reads_corrupt", "pwr_cap_mixed_clean", "pwr_cap_mixed_corrupt",
      "pwr_cap_acts_clean", "pwr_cap_acts_corrupt": begin
        t2 = new(name, vif, avif, seed);
        return t2;
      end
      "pwr_cap_lull": begin t8 = new(name, vif, avif, seed); return t8; end
      "pwr_cap_rank": begin t9 = new(name, vif, avif, seed); return t9; end
      "pwr_fallback": begin t3 = new(name, vif, avif, seed); return t3; end
      "pwr_thermal": begin t4 = new(name, vif, avif, seed); return t4; end
      "pwr_corner_ref": begin t5 = new(name, vif, avif, seed); return t5; end
      "pwr_corner_stuck": begin t6 = new(name, vif, avif, seed); return t6; end
      "pwr_pd_hint": begin t7 = new(name, vif, avif, seed); return t7; end
      default: return null;
    endcase
  endfunction
endpackage
