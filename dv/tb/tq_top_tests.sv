package tq_top_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;

  // Telemetry and emergency drivers, set by the testbench top before any test is built
  virtual tq_pwr_if pwr_vif;

  // One entry of the event log, LOG_DATA_LO and LOG_DATA_HI
  typedef struct {
    bit [31:0] time_value;
    int code;
    int arg;
    int value;
  } tq_log_entry_t;

  function automatic tq_log_entry_t log_entry(bit [31:0] lo, bit [31:0] hi);
    tq_log_entry_t e;
    e.time_value = lo;
    e.code = hi[7:0];
    e.arg = hi[15:8];
    e.value = hi[31:16];
    return e;
  endfunction

  // PORT MONITOR
  // Steps once a cycle, after the environment's step of that cycle, and prints its first errors
  virtual class tq_port_monitor;
    tq_cmd_env env;
    virtual tq_cmd_if vif;
    string label;
    int errors;
    int max_report = 20;

    function new(tq_cmd_env env, virtual tq_cmd_if vif, string label);
      this.env = env;
      this.vif = vif;
      this.label = label;
    endfunction

    pure virtual function void step(longint c);

    function void err(longint c, string msg);
      errors++;
      if (errors <= max_report) $display("%s MONITOR ERROR cycle=%0d: %s", label, c, msg);
    endfunction

    task run();
      forever begin
        @(env.tick);
        step(env.cycle - 1);
      end
    endtask
  endclass

  // BASE TEST
  class tq_top_test;
    string name;
    int unsigned seed;
    tq_cmd_cfg cfg;
    tq_cmd_env env;
    virtual tq_cmd_if vif;
    virtual tq_apb_if avif;
    tq_apb_agent apb;
    tq_reg_model regs;
    int errors;
    string cases = "dv/tests/cases";
    string case_index = "build/top/cases.txt";
    int rh_shadow[3] = '{64, 64, 4};  // RH_HOT, RH_GAP and RH_BURST as written

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      this.name = name;
      this.vif = vif;
      this.avif = avif;
      this.seed = seed;
      cfg = new();
      cfg.seed = seed;
      void'($value$plusargs("cases=%s", cases));
      void'($value$plusargs("case_index=%s", case_index));
    endfunction

    function void fail(string msg);
      errors++;
      $display("TEST ERROR %s: %s", name, msg);
    endfunction

    virtual function void configure();
    endfunction

    virtual task body();
    endtask

    task run();
      int len = $urandom_range(10, 3);
      configure();
      env = new(vif, cfg);
      env.pvif = pwr_vif;
      apb = new(avif);
      regs = new();
      env.reset_at(0, len);
      fork
        env.run();
      join_none
      env.wait_cycles(len + 1);
      body();
      errors += env.finish(name);
    endtask

    // APB
    // Writes are mirrored in the register model, whose sanitizer gives the active set of a commit
    task reg_write(bit [11:0] addr, bit [31:0] data);
      bit slverr;
      @(posedge avif.clk);
      apb.write(addr, data, slverr);
      if (slverr) fail($sformatf("write of 0x%03h got PSLVERR", addr));
      if (addr != REG_CTRL) void'(regs.write(addr, data));
      case (addr)
        REG_RH_HOT: rh_shadow[0] = int'(data[8:0]);
        REG_RH_GAP: rh_shadow[1] = int'(data[15:0]);
        REG_RH_BURST: rh_shadow[2] = int'(data[7:0]);
        default: ;
      endcase
    endtask

    // The steering registers return to their reset values with the block
    function void rh_reset();
      rh_shadow = '{64, 64, 4};
    endfunction

    // Sanitized steering fields: zero becomes 1, and RH_HOT at or above the sanitized RAAMMT
    // becomes RAAMMT - 1, at least 1
    static function void rh_sanitize(int shadow[3], int raammt, output int hot, output int gap, output int burst);
      hot = shadow[0] == 0 ? 1 : shadow[0];
      if (hot >= raammt) hot = raammt - 1 < 1 ? 1 : raammt - 1;
      gap = shadow[1] == 0 ? 1 : shadow[1];
      burst = shadow[2] == 0 ? 1 : shadow[2];
    endfunction

    task reg_read(bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      @(posedge avif.clk);
      apb.read(addr, data, slverr);
      if (slverr) fail($sformatf("read of 0x%03h got PSLVERR", addr));
    endtask

    // Called at the falling edge of the last reset cycle: the read starts in the next cycle
    task read_at_release(bit [11:0] addr, bit [31:0] expected, string label);
      bit [31:0] data;
      fork
        reg_read(addr, data);
        begin
          env.wait_cycles(1);
          if (avif.psel !== 1'b1 || env.release_cycle != env.cycle - 1)
            fail("the APB access did not start in the first cycle after reset");
        end
      join
      if (data !== expected) fail($sformatf("%s read right after reset returned %h", label, data));
    endtask

    // Commit the shadow set. The commit cycle is found from the ports: with only COMMIT_DONE
    // enabled, irq_o rises in the cycle after it. The model takes the sanitized set from there.
    task reg_commit();
      bit [31:0] enable, data;
      sanitized_t next;
      bit [31:0] shadow[NUM_SHADOW];
      longint start, limit;
      reg_read(REG_INT_ENABLE, enable);
      reg_write(REG_INT_ENABLE, 32'h0);
      reg_write(REG_INT_STATUS, 32'h1 << INT_COMMIT_DONE);
      reg_write(REG_INT_ENABLE, 32'h1 << INT_COMMIT_DONE);
      regs.snapshot(shadow);
      regs.sanitize(shadow, next);
      env.expect_commit(active_from(next));
      reg_write(REG_CTRL, 32'h1);
      void'(regs.write(REG_CTRL, 32'h1));
      start = env.cycle;
      limit = start + 64 + 4 * regs.active_bucket_len() + 16;
      while (env.commit_armed && env.cycle < limit) env.wait_cycles(1);
      if (env.commit_armed) begin
        fail($sformatf("no COMMIT_DONE on irq_o within %0d cycles of the request", limit - start));
        env.commit_armed = 1'b0;
        return;
      end
      if (env.commit_cycle - start > 64 + regs.active_bucket_len() + 2)
        fail($sformatf("commit took %0d cycles, more than 64 + BUCKET_LEN", env.commit_cycle - start));
      regs.complete();
      reg_read(REG_CTRL, data);
      if (data[0] !== 1'b0) fail("CTRL.COMMIT still reads 1 after COMMIT_DONE");
      reg_write(REG_INT_STATUS, 32'h1 << INT_COMMIT_DONE);
      reg_write(REG_INT_ENABLE, enable);
      $display("INFO %s commit requested in cycle %0d completed in cycle %0d", name, start, env.commit_cycle);
    endtask

    // Active set of a commit, from the sanitized shadow words
    function tq_active_cfg active_from(sanitized_t set);
      tq_active_cfg c = new();
      c.mode = field(set, REG_MODE, 0, NUM_MODES);
      c.bucket_len = field(set, REG_WINDOW, 0, 9);
      c.est_period = field(set, REG_EST_PERIOD, 0, 20);
      c.tfaw = field(set, REG_TIMING, 0, 8);
      c.trrd_s = field(set, REG_TIMING, 8, 8);
      c.trrd_l = field(set, REG_TIMING, 16, 8);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++)
          c.rank_limit[s][r] = field(set, REG_RANK_ACT_LIMIT0 + 12'(4 * (4 * s + r)), 0, 16);
        c.subch_limit[s] = field(set, REG_SUBCH_ACT_LIMIT0 + 12'(4 * s), 0, 16);
        c.rd_rate[s] = field(set, REG_RD_CAP0 + 12'(4 * s), 0, 10);
        c.rd_depth[s] = field(set, REG_RD_CAP0 + 12'(4 * s), 16, 10);
        c.wr_rate[s] = field(set, REG_WR_CAP0 + 12'(4 * s), 0, 10);
        c.wr_depth[s] = field(set, REG_WR_CAP0 + 12'(4 * s), 16, 10);
      end
      c.chan_limit = field(set, REG_CHAN_ACT_LIMIT, 0, 16);
      c.min_share = field(set, REG_MIN_SHARE, 0, 16);
      c.ramp_act = field(set, REG_RAMP, 0, 16);
      c.ramp_rate = field(set, REG_RAMP, 16, 10);
      c.emer_filter = field(set, REG_EMER_CFG, 0, 2);
      c.emer_act = field(set, REG_EMER_ACT_LIMIT, 0, 16);
      c.emer_rd_rate = field(set, REG_EMER_COL_RATE, 0, 10);
      c.emer_wr_rate = field(set, REG_EMER_COL_RATE, 16, 10);
      c.starve_bound = field(set, REG_STARVE_BOUND, 0, 16);
      c.trefi = field(set, REG_REF_CFG0, 0, 16);
      c.postpone = field(set, REG_REF_CFG0, 16, 4);
      c.pullin = field(set, REG_REF_CFG0, 20, 4);
      c.pullin_timeout = field(set, REG_REF_CFG1, 0, 16);
      c.raaimt = field(set, REG_RAA_CFG0, 0, 9);
      c.raammt = field(set, REG_RAA_CFG0, 16, 9);
      c.ref_dec = field(set, REG_RAA_CFG1, 0, 9);
      c.temp_high = field(set, REG_TEMP_HIGH, 0, 16);
      c.safe_step = field(set, REG_THERM_CFG, 16, 3);
      for (int k = 0; k < THERM_STEPS; k++) begin
        c.therm_act[k] = field(set, REG_THERM_ACT_LIMIT0 + 12'(4 * k), 0, 16);
        c.therm_rd[k] = field(set, REG_THERM_COL_RATE0 + 12'(4 * k), 0, 10);
        c.therm_wr[k] = field(set, REG_THERM_COL_RATE0 + 12'(4 * k), 16, 10);
      end
      c.safe_budget = field(set, REG_PI_CFG, 16, 16);
      c.budget_min = field(set, REG_PI_LIMITS, 0, 16);
      c.budget_max = field(set, REG_PI_LIMITS, 16, 16);
      c.credit_depth = field(set, REG_CREDIT_CFG, 0, 20);
      c.budget_step = field(set, REG_CREDIT_CFG, 20, 12);
      for (int k = 0; k < NUM_REQ_CLASSES; k++)
        c.tenant_map[k] = field(set, REG_TENANT_MAP0 + 12'(4 * (k / 8)), 4 * (k % 8), 3);
      for (int u = 0; u < NUM_TENANTS; u++) c.tenant_limit[u] = field(set, REG_TENANT_ACT_LIMIT0 + 12'(4 * u), 0, 16);
      rh_sanitize(rh_shadow, c.raammt, c.rh_hot, c.rh_gap, c.rh_burst);
      return c;
    endfunction

    static function int field(sanitized_t set, bit [11:0] addr, int lsb, int width);
      return int'((set.value[(addr - SHADOW_BASE) >> 2] >> lsb) & ((64'h1 << width) - 1));
    endfunction

    // Program TIMING with no traffic, check the active copy and hand the values to the model
    task program_timing(int faw, int rrd_s, int rrd_l, int exp_faw, int exp_rrd_s, int exp_rrd_l);
      bit [31:0] data;
      bit [31:0] wanted = {8'h0, 8'(exp_rrd_l), 8'(exp_rrd_s), 8'(exp_faw)};
      stop_traffic();
      reg_write(REG_TIMING, {8'h0, 8'(rrd_l), 8'(rrd_s), 8'(faw)});
      reg_commit();
      reg_read(REG_TIMING + ACTIVE_OFFSET, data);
      if (data !== wanted) fail($sformatf("active TIMING reads %h, expected %h", data, wanted));
      env.model.set_timing(exp_faw, exp_rrd_s, exp_rrd_l);
      env.wait_cycles(2);
    endtask

    task program_mode(bit [NUM_MODES-1:0] mode);
      bit [31:0] data;
      stop_traffic();
      reg_write(REG_MODE, 32'(mode));
      reg_commit();
      reg_read(REG_MODE + ACTIVE_OFFSET, data);
      if (data !== 32'(mode)) fail($sformatf("active MODE reads %h, expected %h", data, mode));
    endtask

    // Tenant map and limits into the shadows; map[k] is the tenant of class k. The next commit
    // makes them active, and the model takes them from the sanitized set.
    task write_tenants(int map[NUM_REQ_CLASSES], int limit[MAX_TENANTS]);
      for (int i = 0; i < 2; i++) begin
        bit [31:0] word = '0;
        for (int k = 0; k < 8; k++) word[4*k+:3] = 3'(map[8*i+k]);
        reg_write(REG_TENANT_MAP0 + 12'(4 * i), word);
      end
      for (int u = 0; u < MAX_TENANTS; u++) reg_write(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), limit[u]);
    endtask

    // Map, limits and MODE in one commit, under traffic or not
    task program_tenants(int map[NUM_REQ_CLASSES], int limit[MAX_TENANTS], bit [NUM_MODES-1:0] mode);
      write_tenants(map, limit);
      reg_write(REG_MODE, 32'(mode));
      reg_commit();
    endtask

    // The power cap's budget pinned at mw, the safe level included, so the loop cannot move it
    task pin_budget(int mw);
      reg_write(REG_PI_LIMITS, {16'(mw), 16'(mw)});
      reg_write(REG_PI_CFG, {16'(mw), 16'd500});
    endtask

    task play(string file);
      env.play({cases, "/", file});
    endtask

    // TRAFFIC AND RESET
    // Saturating demand on both subchannels: every slot offered in bursts of three, with no idle
    // runs, power-down or self-refresh
    function void saturating_traffic(int row_hit, int ap, int write);
      cfg.density = 4;
      cfg.p_full = 90;
      cfg.p_idle = 0;
      cfg.req_rate = 100;
      cfg.req_burst = 3;
      cfg.p_row_hit = row_hit;
      cfg.p_ap = ap;
      cfg.p_write = write;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
      cfg.watchdog = 4000;
    endfunction

    task stop_traffic();
      foreach (env.sched[s]) env.sched[s].enabled = 1'b0;
      env.wait_cycles(LATENCY + 1);
    endtask

    // rst_n low for len cycles from the next one. The task returns at the falling edge of the last
    // reset cycle, so an APB access started then begins in the first cycle after reset.
    task reset_for(int len);
      longint at = env.cycle + 1;
      env.reset_at(at, len);
      while (env.cycle < at + len) env.wait_cycles(1);
    endtask

    // The same, returning in the first cycle after reset
    task reset_block(int len);
      reset_for(len);
      env.wait_cycles(1);
    endtask

    // One temperature sample of DIMM d, strobed for a cycle
    task strobe_temp(int d, int value, int status);
      pwr_vif.temp_valid = 1'b1;
      pwr_vif.temp_dimm = 1'(d);
      pwr_vif.temp_sample = 16'(value);
      pwr_vif.temp_status = 16'(status);
      env.wait_cycles(1);
      pwr_vif.temp_valid = 1'b0;
    endtask

    // PASSES BEYOND THE CAPS
    // Every read (k 0) or write (k 1) of subchannel s on the PHY lanes in cycles first..last,
    // against R * T / 256 + D + U + F over every interval in that range. Sums are kept in 1/256
    // of a command, so the check is exact. The worst interval of plain overrun (passes less
    // R * T / 256) is reported with its own U and F.
    function bit credit_bound(string label, int s, int k, int rate, int depth, longint first, longint last,
                              output real unexplained, output real per_cycle);
      longint x = 0, x_low = 0, worst = 0;
      longint y = 0, y_low = 0, over = 0;
      longint y_low_at = first - 1, over_first = first, over_last = first - 1;
      longint n = 0, u = 0, f = 0, urgent_cycles = 0, over_u = 0, over_f = 0;
      string kind = k == 0 ? "read" : "write";
      bit ok = 1'b1;
      for (longint t = first; t <= last; t++) begin
        int p = env.model.col_at(s, k, t), pu = env.model.col_urgent_at(s, k, t);
        int pf = env.model.col_forced_at(s, k, t);
        n += p;
        u += pu;
        f += pf;
        urgent_cycles += env.model.urgent_at(s, t);
        x += 256 * (p - pu - pf) - rate;
        if (x - x_low > worst) worst = x - x_low;
        if (x < x_low) x_low = x;
        y += 256 * p - rate;
        if (y - y_low > over) begin
          over = y - y_low;
          over_first = y_low_at + 1;
          over_last = t;
        end
        if (y < y_low) begin
          y_low = y;
          y_low_at = t;
        end
      end
      for (longint t = over_first; t <= over_last; t++) begin
        over_u += env.model.col_urgent_at(s, k, t);
        over_f += env.model.col_forced_at(s, k, t);
      end
      unexplained = real'(worst) / 256.0;
      per_cycle = real'(n) / real'(last - first + 1);
      $display("MEASURED %s %s sub=%0d %s rate=%0d depth=%0d cycles=%0d passes=%0d urgent=%0d forced=%0d urgent_cycles=%0d per_cycle=%0.4f target=%0.4f",
               name, label, s, kind, rate, depth, last - first + 1, n, u, f, urgent_cycles,
               real'(n) / real'(last - first + 1), real'(rate) / 256.0);
      $display("MEASURED %s %s sub=%0d %s worst_overrun=%0.2f over_cycles=%0d..%0d with urgent=%0d forced=%0d bound=%0.2f unexplained_over_rate=%0.2f depth=%0d",
               name, label, s, kind, real'(over) / 256.0, over_first, over_last, over_u, over_f,
               real'(depth + over_u + over_f), real'(worst) / 256.0, depth);
      if (last < first) begin
        fail($sformatf("%s: no cycle to measure", label));
        return 1'b0;
      end
      if (over > 256 * (depth + over_u + over_f)) begin
        fail($sformatf("%s sub %0d %ss: %0.2f commands over R * T / 256 in cycles %0d..%0d, bound D + U + F = %0d + %0d + %0d",
                       label, s, kind, real'(over) / 256.0, over_first, over_last, depth, over_u, over_f));
        ok = 1'b0;
      end
      if (worst > 256 * depth) begin
        fail($sformatf("%s sub %0d %ss: passes other than urgent and forced ran %0.2f commands ahead of the rate in some interval, depth %0d",
                       label, s, kind, real'(worst) / 256.0, depth));
        ok = 1'b0;
      end
      if (u > 2 * urgent_cycles) begin
        fail($sformatf("%s sub %0d %ss: %0d urgent passes in %0d cycles with a rank urgent, more than 2 per cycle",
                       label, s, kind, u, urgent_cycles));
        ok = 1'b0;
      end
      if (env.model.cas.saturated != 0) begin
        fail($sformatf("%s: a credit reached its saturation value in %0d updates, the bound does not apply",
                       label, env.model.cas.saturated));
        ok = 1'b0;
      end
      return ok;
    endfunction

    // Activates in every window of 16 buckets ending with buckets first..last, for every rank,
    // subchannel and the channel, against L + M + F. M counts the first MIN_SHARE activates of
    // each rank in the window and F the forced ones. A rank also obeys max(L, MIN_SHARE) + F.
    function bit window_bound(string label, int rank_limit[NUM_SUBCH][NUM_RANKS], int subch_limit[NUM_SUBCH],
                              int chan_limit, int share, longint first, longint last, output int most_share,
                              output int most_forced);
      int worst_rank = -1 << 30, worst_subch = -1 << 30, worst_chan = -1 << 30;
      int most_m = 0, most_f = 0, windows = 0;
      bit ok = 1'b1;
      for (longint k = first; k <= last; k++) begin
        int chan_n = 0, chan_m = 0, chan_f = 0;
        windows++;
        for (int s = 0; s < NUM_SUBCH; s++) begin
          int sub_n = 0, sub_m = 0, sub_f = 0;
          for (int r = 0; r < NUM_RANKS; r++) begin
            int n = env.model.window_acts(s, r, k), f = env.model.window_acts(s, r, k, 1);
            int l = rank_limit[s][r] > share ? rank_limit[s][r] : share;
            sub_n += n;
            sub_m += n < share ? n : share;
            sub_f += f;
            if (n - rank_limit[s][r] > worst_rank) worst_rank = n - rank_limit[s][r];
            if (n > l + f) begin
              fail($sformatf("%s rank %0d.%0d: %0d activates in the window of bucket %0d, bound max(L, MIN_SHARE) + F = %0d + %0d",
                             label, s, r, n, k, l, f));
              ok = 1'b0;
            end
          end
          if (sub_n - subch_limit[s] > worst_subch) worst_subch = sub_n - subch_limit[s];
          if (sub_m > most_m) most_m = sub_m;
          if (sub_f > most_f) most_f = sub_f;
          if (sub_n > subch_limit[s] + sub_m + sub_f) begin
            fail($sformatf("%s subchannel %0d: %0d activates in the window of bucket %0d, bound L + M + F = %0d + %0d + %0d",
                           label, s, sub_n, k, subch_limit[s], sub_m, sub_f));
            ok = 1'b0;
          end
          chan_n += sub_n;
          chan_m += sub_m;
          chan_f += sub_f;
        end
        if (chan_n - chan_limit > worst_chan) worst_chan = chan_n - chan_limit;
        if (chan_n > chan_limit + chan_m + chan_f) begin
          fail($sformatf("%s channel: %0d activates in the window of bucket %0d, bound L + M + F = %0d + %0d + %0d",
                         label, chan_n, k, chan_limit, chan_m, chan_f));
          ok = 1'b0;
        end
      end
      $display("MEASURED %s %s windows=%0d most_over_limit rank=%0d subch=%0d chan=%0d most_share_per_subch=%0d most_forced_per_subch=%0d",
               name, label, windows, worst_rank, worst_subch, worst_chan, most_m, most_f);
      most_share = most_m;
      most_forced = most_f;
      if (windows == 0) begin
        fail($sformatf("%s: no whole window to measure", label));
        ok = 1'b0;
      end
      return ok;
    endfunction

    // Every case file whose name starts with prefix, from a list the build writes
    task play_all(string prefix, output int n);
      int fd;
      string line;
      n = 0;
      fd = $fopen(case_index, "r");
      if (fd == 0) begin
        fail($sformatf("case index %s cannot be read", case_index));
        return;
      end
      while ($fgets(line, fd)) begin
        string file;
        if ($sscanf(line, "%s", file) != 1) continue;
        if (file.len() < prefix.len() || file.substr(0, prefix.len() - 1) != prefix) continue;
        $display("INFO %s case %s", name, file);
        play(file);
        n++;
      end
      $fclose(fd);
    endtask
  endclass

  // PATH_RANDOM: the whole path, every cycle, with mixes chosen by the seed
  class test_path_random extends tq_top_test;
    bit [NUM_MODES-1:0] mode;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 12000;
      cfg.p_unknown = 2;
      cfg.p_nop = 2;
      cfg.p_mode = 1;
      case (seed % 6)
        1: begin
          cfg.density = 4;
          cfg.p_full = 80;
        end
        2: begin
          cfg.density = 2;
          cfg.p_write = 60;
          cfg.p_ap = 50;
          cfg.ref_lazy = 1;
        end
        3: begin
          cfg.density = 4;
          cfg.p_full = 20;
          cfg.p_idle = 50;
          cfg.req_rate = 25;
          cfg.p_pd = 10;
          cfg.p_sr = 5;
        end
        4: begin
          cfg.density = 3;
          cfg.p_row_hit = 10;
          cfg.p_refsb = 70;
          cfg.rfm_after = 12;
          cfg.p_unknown = 10;
          cfg.p_nop = 10;
          cfg.p_mode = 5;
          cfg.p_shuffle = 40;
        end
        5: begin
          cfg.density = 1;
          cfg.req_rate = 90;
          cfg.ref_lazy = 1;
          cfg.p_refsb = 50;
        end
        default: begin
          cfg.density = $urandom_range(4, 1);
          cfg.p_full = $urandom_range(100);
          cfg.p_idle = $urandom_range(30);
          cfg.req_rate = $urandom_range(100, 20);
          cfg.p_write = $urandom_range(70);
          cfg.p_row_hit = $urandom_range(95);
          cfg.p_ap = $urandom_range(60);
          cfg.p_shuffle = $urandom_range(50);
          cfg.ref_lazy = $urandom_range(1);
          cfg.p_sr = $urandom_range(5);
          cfg.p_pd = $urandom_range(10);
        end
      endcase
      mode = seed % 3 == 0 ? NUM_MODES'($urandom_range(15, 1)) : '0;
      $display("INFO %s density=%0d p_full=%0d p_idle=%0d req_rate=%0d p_write=%0d p_row_hit=%0d ref_lazy=%0d",
               name, cfg.density, cfg.p_full, cfg.p_idle, cfg.req_rate, cfg.p_write, cfg.p_row_hit, cfg.ref_lazy);
    endfunction

    virtual task body();
      if (mode != 0) begin
        $display("INFO %s MODE=%h", name, mode);
        // The power cap's budget is pinned at full scale, where its credit never binds, so the
        // run stays cycle exact. The power tests cover the credit.
        pin_budget('hFFFF);
        program_mode(mode);
      end
      env.run_traffic(cfg.traffic_cycles);
    endtask
  endclass

  // FAW_BOUNDARY: activate timing at its edges, with reset and programmed TIMING values
  class test_faw_boundary extends tq_top_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.set_loose(32, 8, 13);
      cfg.traffic_cycles = 5000;
      cfg.p_row_hit = 5;
      cfg.p_ap = 70;
      cfg.density = 4;
      cfg.p_full = 70;
    endfunction

    virtual task body();
      play("thr_faw_reset.txt");
      play("thr_faw_default.txt");
      env.run_traffic(cfg.traffic_cycles, 1);

      // programmed values, with the scheduler still looser; a reset would restore TIMING, so
      // the programmed case runs without one
      program_timing(5, 6, 7, 8, 8, 8);
      program_timing(48, 10, 20, 48, 10, 20);
      env.dram.tm.tFAW = 48;
      env.dram.tm.tRRD_S = 10;
      env.dram.tm.tRRD_L = 20;
      env.play({cases, "/top_faw_programmed.txt"}, 0);
      env.run_traffic(cfg.traffic_cycles, 1);

      // values drawn by the seed, clamped by the sanitizer where they are inconsistent
      begin
        int faw = $urandom_range(255, 1), rrd_s = $urandom_range(64, 1), rrd_l = $urandom_range(128, 1);
        int s_faw, s_rrd_s, s_rrd_l;
        sanitize(faw, rrd_s, rrd_l, s_faw, s_rrd_s, s_rrd_l);
        $display("INFO %s TIMING written %0d/%0d/%0d, active %0d/%0d/%0d", name, faw, rrd_s, rrd_l,
                 s_faw, s_rrd_s, s_rrd_l);
        program_timing(faw, rrd_s, rrd_l, s_faw, s_rrd_s, s_rrd_l);
        env.dram.tm.tFAW = s_faw;
        env.dram.tm.tRRD_S = s_rrd_s;
        env.dram.tm.tRRD_L = s_rrd_l;
        env.run_traffic(cfg.traffic_cycles / 2);
      end
    endtask

    // TIMING rules in their order: TRRD_S, then TRRD_L, then TFAW
    function void sanitize(int faw, int rrd_s, int rrd_l, output int s_faw, output int s_rrd_s,
                           output int s_rrd_l);
      s_rrd_s = rrd_s < 8 ? 8 : rrd_s;
      s_rrd_l = rrd_l < s_rrd_s ? s_rrd_s : rrd_l;
      s_faw = faw < s_rrd_l ? s_rrd_l : faw;
    endfunction
  endclass

  // WIDTH_HOLD_REPLAY: alternates, width drops, holds, renewal and replays
  class test_width_hold_replay extends tq_top_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 6000;
      cfg.density = 4;
      cfg.p_full = 90;
      cfg.p_shuffle = 30;
      cfg.p_row_hit = 85;
      cfg.p_ap = 5;
      cfg.p_write = 15;
      cfg.req_rate = 90;
      cfg.p_unknown = 20;
      cfg.p_nop = 20;
      cfg.filler = 1;
      if (seed % 2 == 0) cfg.set_loose(32, 8, 13);
    endfunction

    virtual task body();
      int n, p;
      play_all("thr_hold", n);
      play("top_hold_order.txt");
      play_all("thr_protocol_", p);
      $display("INFO %s directed cases=%0d protocol cases=%0d", name, n + 1, p);
      if (n == 0 || p == 0) fail("no hold or protocol case was found");
      env.run_traffic(cfg.traffic_cycles);
    endtask
  endclass

  // RESET_MID_TRAFFIC: resets with commands in flight, an offer and an APB access right after
  class test_reset_mid_traffic extends tq_top_test;
    int resets = 8;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 8000;
      cfg.density = 4;
      cfg.p_full = 80;
      cfg.p_idle = 0;
      if (seed % 2 == 0) cfg.set_loose(32, 8, 13);
    endfunction

    virtual task body();
      play("thr_reset_rd_pre.txt");
      fork
        env.run_traffic(cfg.traffic_cycles);
        inject();
      join
      $display("INFO %s resets=%0d with an offer in the first cycle after=%0d", name, env.resets,
               env.n_release_offers);
      // After a reset every bank is blocked at RAAMMT, so the scheduler often has nothing to offer in
      // the first cycle; one release with an offer is required.
      if (env.n_release_offers == 0) fail("no reset was followed at once by an offer");
    endtask

    task inject();
      env.wait_cycles(300);
      for (int i = 0; i < resets && !env.stop; i++) begin
        int len = i == 0 ? 1 : $urandom_range(20, 1);
        longint start = env.cycle + 1;
        env.reset_at(start, len);
        while (env.cycle < start + len) env.wait_cycles(1);
        read_at_release(REG_ID, ID_VALUE, "ID");
        env.wait_cycles($urandom_range(900, 300));
      end
    endtask
  endclass

  // SELF_REFRESH_EXIT: activate state from before self-refresh must have expired
  class test_self_refresh_exit extends tq_top_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.set_loose(32, 8, 13);
      cfg.traffic_cycles = 8000;
      cfg.req_rate = 40;
      cfg.p_sr = 30;
      cfg.p_pd = 5;
      cfg.sr_min = 33;
      cfg.sr_max = 400;
      cfg.p_row_hit = 20;
    endfunction

    virtual task body();
      play("thr_sr_exit.txt");
      env.run_traffic(cfg.traffic_cycles);
      if (env.dram.count[0][CLS_SRE] + env.dram.count[1][CLS_SRE] < 10) fail("fewer than 10 self-refresh entries");
    endtask
  endclass

  // DECODE_CLASSES: every class and the reserved encodings, passed unchanged
  class test_decode_classes extends tq_top_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 4000;
      cfg.p_unknown = 30;
      cfg.p_nop = 30;
      cfg.p_mode = 20;
      cfg.p_refsb = 50;
      cfg.rfm_after = 8;
      cfg.p_pd = 10;
      cfg.p_sr = 5;
      cfg.p_wrp = 30;
    endfunction

    virtual task body();
      play("thr_decode_classes.txt");
      env.run_traffic(cfg.traffic_cycles);
      for (int k = 1; k < 16; k++)
        if (env.dram.count[0][k] + env.dram.count[1][k] == 0)
          fail($sformatf("class %s never reached the DRAM", cmd_class_e'(k)));
    endtask
  endclass

  // TRANSPARENCY: with no limit binding, nothing is delayed
  class test_transparency extends tq_top_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 6000;
      if (seed % 2 == 0) begin
        cfg.sched_tm.tFAW = 40;
        cfg.sched_tm.tRRD_S = 10;
        cfg.sched_tm.tRRD_L = 16;
      end
    endfunction

    virtual task body();
      longint late;
      program_mode(4'h0);

      // at most two candidates and no early activates: nothing may be left out after offer 3
      cfg.density = 2;
      cfg.p_full = 60;
      cfg.act_quiet = 1;
      env.warmup_until = env.cycle;
      env.run_traffic(cfg.traffic_cycles);
      late = env.n_left_late;
      $display("INFO %s left_out_after_offer_3=%0d with at most two candidates", name, late);
      if (late != 0) fail($sformatf("%0d candidates left out with no limit binding", late));

      // full density, seed-dependent mix
      cfg.density = 4;
      cfg.p_full = 70;
      cfg.act_quiet = 0;
      cfg.p_unknown = 3;
      cfg.p_nop = 3;
      env.run_traffic(cfg.traffic_cycles);
      $display("delayed=%0d", env.sb.delayed);
      if (env.sb.delayed != 0) fail($sformatf("%0d commands delayed with no limit binding", env.sb.delayed));
    endtask
  endclass

  // THROUGHPUT: four candidates in and two out per subchannel every cycle
  class test_throughput extends tq_top_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.traffic_cycles = 4000;
      cfg.density = 4;
      cfg.p_full = 100;
      cfg.p_idle = 0;
      cfg.p_shuffle = 0;
      cfg.filler = 1;
      cfg.act_quiet = 1;
      cfg.no_overlap = 1;
      cfg.req_rate = 100;
      cfg.rfm_after = 0;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
    endfunction

    virtual task body();
      longint seen, full, two, passed;
      env.warmup_until = env.cycle + 40;
      env.measure_until = env.cycle + cfg.traffic_cycles;
      env.run_traffic(cfg.traffic_cycles);
      seen = env.n_seen[0] + env.n_seen[1];
      full = env.n_full[0] + env.n_full[1];
      two = env.n_full_two[0] + env.n_full_two[1];
      passed = env.n_passed_window[0] + env.n_passed_window[1];
      $display("throughput: offers=%0d with_4_candidates=%0d with_2_passed=%0d passes_per_offer=%0.3f latency=%0d",
               seen, full, two, seen > 0 ? real'(passed) / real'(seen) : 0.0, LATENCY);
      // Refresh at the halved interval of a DIMM with no temperature source takes ranks away from
      // the scheduler, so fewer offers are full than with a cool DIMM.
      if (seen == 0 || full * 100 < seen * 75) fail($sformatf("only %0d of %0d offers carried four candidates", full, seen));
      if (two != full) fail($sformatf("%0d of %0d full offers did not pass exactly two", full - two, full));
    endtask
  endclass

  // THROTTLE TESTS
  // Shared set-up: saturating activate traffic, helpers for limits under traffic and for
  // activates per window measured on the PHY
  class tq_thr_test extends tq_top_test;
    int bucket_len = 16;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      cfg.density = 4;
      cfg.p_full = 90;
      cfg.p_idle = 0;
      cfg.req_rate = 100;
      cfg.req_burst = 3;
      cfg.p_row_hit = 5;
      cfg.p_ap = 80;
      cfg.p_write = 30;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
      cfg.watchdog = 4000;
      cfg.budget_cycles = 200000;
    endfunction

    function int window_len();
      return 16 * bucket_len;
    endfunction

    function int ceiling_c();
      return tq_reg_model::ceiling(bucket_len, regs.shadow_field(REG_TIMING, "TFAW"));
    endfunction

    // Window, long estimation period (the loop then has no power source), no early forcing
    task base_setup(int starve = 16'hFFFF);
      reg_write(REG_WINDOW, bucket_len);
      reg_write(REG_EST_PERIOD, 20'hFFFFF);
      reg_write(REG_STARVE_BOUND, starve);
      reg_write(REG_RAMP, {6'h0, 10'd1023, 16'hFFFF});
      env.starve_bound = starve;
    endtask

    task run_for(longint cycles);
      longint stop_at = env.cycle + cycles;
      while (env.cycle < stop_at && !env.stop) env.wait_cycles(1);
    endtask

    // Bucket of the model, one cycle behind the block
    function longint bucket_now();
      return env.model.tb.bucket;
    endfunction

    // Largest window count over the windows ending with buckets first..last
    function int max_window(int s, int r, longint first, longint last);
      int m = 0;
      for (longint k = first; k <= last; k++) begin
        int n = env.model.window_acts(s, r, k);
        if (n > m) m = n;
      end
      return m;
    endfunction

    function int min_window(int s, int r, longint first, longint last);
      int m = 32'h7FFF_FFFF;
      for (longint k = first; k <= last; k++) begin
        int n = env.model.window_acts(s, r, k);
        if (n < m) m = n;
      end
      return m;
    endfunction

    function longint forced(int kind);
      return env.model.n_forced[0][kind] + env.model.n_forced[1][kind];
    endfunction

    function longint throttled(int kind);
      return env.model.n_throttle[0][kind] + env.model.n_throttle[1][kind];
    endfunction

    task set_rank_limits(int limit[NUM_SUBCH][NUM_RANKS]);
      for (int s = 0; s < NUM_SUBCH; s++)
        for (int r = 0; r < NUM_RANKS; r++)
          reg_write(REG_RANK_ACT_LIMIT0 + 12'(4 * (4 * s + r)), limit[s][r]);
    endtask

    task set_all_limits(int rank, int subch, int chan, int share);
      for (int i = 0; i < 8; i++) reg_write(REG_RANK_ACT_LIMIT0 + 12'(4 * i), rank);
      for (int s = 0; s < NUM_SUBCH; s++) reg_write(REG_SUBCH_ACT_LIMIT0 + 12'(4 * s), subch);
      reg_write(REG_CHAN_ACT_LIMIT, chan);
      reg_write(REG_MIN_SHARE, share);
    endtask

    // Active value of a register as the sanitizer left it
    function int active(bit [11:0] addr, int lsb, int width);
      return int'((regs.value[addr + ACTIVE_OFFSET] >> lsb) & ((64'h1 << width) - 1));
    endfunction

    task check_activity();
      if (throttled(0) + throttled(1) + throttled(2) == 0) fail("no command was throttled");
    endtask

    // Requests of n activates to rank r of subchannel s, over the banks in turn. Each takes a row
    // the bank has not had, so none is a row hit.
    function void queue_requests(int s, int r, int n);
      tq_sched sched = env.sched[s];
      for (int i = 0; i < n; i++) begin
        int b = i % NUM_BANKS;
        tq_req q = new();
        sched.last_row[r][b] = (sched.last_row[r][b] + 1) & 16'hFFFF;
        q.row = sched.last_row[r][b];
        q.write = $urandom_range(99) < cfg.p_write;
        q.req_class = cfg.draw_class();
        sched.rq[r][b].push_back(q);
      end
    endfunction
  endclass

  // ACT_LIMITS: the rank, subchannel and channel activate limits, each binding in turn
  class test_act_limits extends tq_thr_test;
    longint mixed_last;                                    // last bucket of mixed traffic
    longint turn_first[NUM_RANKS], turn_last[NUM_RANKS];  // buckets of each rank's turn

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int c, phase_cycles = 5000;
      base_setup();
      reg_write(REG_MODE, 1 << MODE_BUDGET);
      reg_commit();
      c = ceiling_c();
      env.start_traffic();
      for (int level = 0; level < 3; level++) begin
        int rank_lim[NUM_SUBCH][NUM_RANKS];
        int subch_lim[NUM_SUBCH];
        int chan_lim = 4 * c, share = 1;
        longint first, last;
        foreach (rank_lim[s, r]) rank_lim[s][r] = c;
        foreach (subch_lim[s]) subch_lim[s] = 2 * c;
        case (level)
          0: foreach (rank_lim[s, r]) rank_lim[s][r] = $urandom_range(20, 6);
          1: foreach (subch_lim[s]) subch_lim[s] = $urandom_range(60, 24);
          default: chan_lim = $urandom_range(90, 40);
        endcase
        set_rank_limits(rank_lim);
        for (int s = 0; s < NUM_SUBCH; s++) reg_write(REG_SUBCH_ACT_LIMIT0 + 12'(4 * s), subch_lim[s]);
        reg_write(REG_CHAN_ACT_LIMIT, chan_lim);
        reg_write(REG_MIN_SHARE, share);
        reg_commit();
        first = bucket_now() + NUM_BUCKETS + 1;
        run_for(phase_cycles);
        if (level == 0) rank_turns(rank_lim);
        last = bucket_now() - 1;
        measure(level, rank_lim, subch_lim, chan_lim, share, first, last);
      end
      env.drain_traffic();
      check_activity();
      if (forced(0) != 0) fail($sformatf("%0d activates were forced with the guard set to its longest bound", forced(0)));
    endtask

    // Mixed traffic keeps the request queue and the plan of a subchannel full of the ranks with
    // low limits, so a rank with a high limit can stay short of it for a whole phase. Once that
    // backlog has drained, each rank index in turn gets twice its limit in requests on both
    // subchannels with nothing else queued.
    task rank_turns(int rank_lim[NUM_SUBCH][NUM_RANKS]);
      mixed_last = bucket_now() - 1;
      env.drain_traffic();
      for (int r = 0; r < NUM_RANKS; r++) begin
        turn_first[r] = bucket_now() + 1;
        foreach (env.sched[s]) queue_requests(s, r, 2 * rank_lim[s][r]);
        env.drain_traffic();
        turn_last[r] = bucket_now() - 1;
      end
      env.start_traffic();
    endtask

    // Buckets from the start of rank r's turn to the first window that reached the limit
    function int turn_reach(int s, int r, int limit);
      for (longint k = turn_first[r]; k <= turn_last[r]; k++)
        if (env.model.window_acts(s, r, k) >= limit) return int'(k - turn_first[r]);
      return -1;
    endfunction

    // Minimum-share passes bypass the subchannel and channel limits, one per rank at share 1
    task measure(int level, int rank_lim[NUM_SUBCH][NUM_RANKS], int subch_lim[NUM_SUBCH], int chan_lim,
                 int share, longint first, longint last);
      string what = level == 0 ? "rank" : level == 1 ? "subch" : "chan";
      if (last - first < 8) begin
        fail($sformatf("%s phase too short to measure", what));
        return;
      end
      if (level == 0) begin
        for (int s = 0; s < NUM_SUBCH; s++)
          for (int r = 0; r < NUM_RANKS; r++) begin
            int m = max_window(s, r, first, last);
            $display("MEASURED %s seed=%0d limit=rank sub=%0d rank=%0d limit=%0d max_per_window=%0d mixed_max=%0d turn_max=%0d turn_reached_after_buckets=%0d",
                     name, seed, s, r, rank_lim[s][r], m, max_window(s, r, first, mixed_last),
                     max_window(s, r, turn_first[r], turn_last[r]), turn_reach(s, r, rank_lim[s][r]));
            if (m > rank_lim[s][r]) fail($sformatf("rank %0d.%0d passed %0d activates in a window, limit %0d", s, r, m, rank_lim[s][r]));
            if (m < rank_lim[s][r]) fail($sformatf("rank %0d.%0d never reached its limit %0d (%0d)", s, r, rank_lim[s][r], m));
          end
      end else if (level == 1) begin
        for (int s = 0; s < NUM_SUBCH; s++) begin
          int m = max_window(s, -1, first, last);
          $display("MEASURED %s seed=%0d limit=subch sub=%0d limit=%0d max_per_window=%0d", name, seed, s,
                   subch_lim[s], m);
          if (m > subch_lim[s] + NUM_RANKS * share)
            fail($sformatf("subchannel %0d passed %0d activates in a window, limit %0d", s, m, subch_lim[s]));
          if (m < subch_lim[s]) fail($sformatf("subchannel %0d never reached its limit %0d (%0d)", s, subch_lim[s], m));
        end
      end else begin
        int m = max_window(-1, -1, first, last);
        $display("MEASURED %s seed=%0d limit=chan limit=%0d max_per_window=%0d", name, seed, chan_lim, m);
        if (m > chan_lim + NUM_RANKS_TOTAL * share)
          fail($sformatf("the channel passed %0d activates in a window, limit %0d", m, chan_lim));
        if (m < chan_lim) fail($sformatf("the channel never reached its limit %0d (%0d)", chan_lim, m));
      end
    endtask
  endclass

  // MIN_SHARE: every rank with work keeps its minimum share while the channel is exhausted
  class test_min_share extends tq_thr_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
      bucket_len = 32;
    endfunction

    virtual task body();
      int c, share, chan;
      longint first, last;
      base_setup();
      c = ceiling_c();
      share = $urandom_range(6, 3);
      chan = 8 * share + $urandom_range(8);
      set_all_limits(c, 2 * c, chan, share);
      reg_write(REG_MODE, 1 << MODE_BUDGET);
      env.start_traffic();
      reg_commit();
      first = bucket_now() + NUM_BUCKETS + 1;
      run_for(12000);
      last = bucket_now() - 1;
      env.drain_traffic();
      begin
        int total = max_window(-1, -1, first, last);
        $display("MEASURED %s seed=%0d chan_limit=%0d min_share=%0d chan_max_per_window=%0d", name, seed, chan,
                 share, total);
        if (total > chan + NUM_RANKS_TOTAL * share)
          fail($sformatf("the channel passed %0d activates in a window, limit %0d plus the shares", total, chan));
        for (int s = 0; s < NUM_SUBCH; s++)
          for (int r = 0; r < NUM_RANKS; r++) begin
            int lo = min_window(s, r, first, last), hi = max_window(s, r, first, last);
            $display("MEASURED %s seed=%0d sub=%0d rank=%0d min_per_window=%0d max_per_window=%0d", name, seed, s, r,
                     lo, hi);
          end
        $display("MEASURED %s seed=%0d throttled_activates_judged=%0d under_share=%0d", name, seed,
                 env.model.share_checked, env.model.share_errors);
        if (env.model.share_checked == 0) fail("no activate was throttled under an exhausted channel");
        if (env.model.share_errors != 0)
          fail($sformatf("%0d activates were throttled with their rank under its minimum share", env.model.share_errors));
      end
      check_activity();
    endtask
  endclass

  // SPLIT_R4: one unit of channel headroom, one subchannel busy and the other replaying into it
  class test_split_r4 extends tq_thr_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int c;
      tq_cmd_cfg light;
      base_setup();
      c = ceiling_c();
      set_all_limits(c, 2 * c, $urandom_range(40, 24), 1);
      reg_write(REG_MODE, 1 << MODE_BUDGET);
      reg_commit();

      // subchannel 1 has one rank with little work
      light = new cfg;
      light.req_rate = 30;
      light.req_burst = 1;
      light.rank_mask = 1 << $urandom_range(NUM_RANKS - 1);
      env.sched[1].cfg = light;
      env.model.budget.clear_counts();
      env.start_traffic();
      run_for(15000);
      env.drain_traffic();
      $display("MEASURED %s seed=%0d uneven_splits_by_flag sub0=%0d sub1=%0d by_older_flag=%0d activates sub0=%0d sub1=%0d",
               name, seed, env.model.budget.flag_splits[0], env.model.budget.flag_splits[1],
               env.model.budget.older_splits, env.dram.count[0][CLS_ACT], env.dram.count[1][CLS_ACT]);
      $display("MEASURED %s seed=%0d longest_activate_wait=%0d forced_activates=%0d", name, seed, env.max_wait[0], forced(0));
      if (env.model.budget.flag_splits[1] == 0) fail("the light subchannel never took a split by its withheld flag");
      if (forced(0) != 0) fail($sformatf("%0d activates needed the starvation guard", forced(0)));
      check_activity();
    endtask
  endclass

  // ZERO_BUDGET: a rank limit written to zero in the middle of a window
  class test_zero_budget extends tq_thr_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int c, s = $urandom_range(NUM_SUBCH - 1), r = $urandom_range(NUM_RANKS - 1), idx;
      longint last, commit;
      bit [31:0] flags;
      base_setup();
      c = ceiling_c();
      set_all_limits(24, 2 * c, 4 * c, 1);
      reg_write(REG_MODE, 1 << MODE_BUDGET);
      reg_commit();
      env.start_traffic();
      run_for(3000 + $urandom_range(200));
      idx = 4 * s + r;
      reg_write(REG_CLAMP_FLAGS0, 32'hFFFF_FFFF);
      reg_write(REG_RANK_ACT_LIMIT0 + 12'(4 * idx), 0);
      reg_commit();
      commit = env.commit_cycle;
      run_for(16 * window_len() / 4 + 2000);
      last = bucket_now() - 1;
      env.drain_traffic();

      reg_read(REG_RANK_ACT_LIMIT0 + ACTIVE_OFFSET + 12'(4 * idx), flags);
      if (flags !== 32'h1) fail($sformatf("active RANK_ACT_LIMIT%0d reads %0d, expected 1", idx, flags));
      reg_read(REG_CLAMP_FLAGS0, flags);
      if (!flags[CLF_RANK_LIMIT0 + idx]) fail($sformatf("clamp flag of RANK_ACT_LIMIT%0d not set", idx));

      // old counts stay in the window; the rank passes again only once they have dropped out
      begin
        longint k1 = env.model.bucket_of(commit + 1) + 1;
        int window_before = env.model.window_acts(s, r, k1 - 2), after = 0;
        for (longint k = k1; k <= last; k++) begin
          int kept = 0, fresh = 0;
          for (longint b = k - NUM_BUCKETS + 1; b <= k; b++) begin
            if (b < k1) kept += env.model.acts_in(s, r, b);
            else fresh += env.model.acts_in(s, r, b);
          end
          after += env.model.acts_in(s, r, k);
          if (fresh > 1) fail($sformatf("rank %0d.%0d passed %0d activates in the window of bucket %0d at limit 1", s, r, fresh, k));
          if (kept > 0 && env.model.acts_in(s, r, k) > 0)
            fail($sformatf("rank %0d.%0d passed an activate in bucket %0d with %0d older activates still counted", s, r, k, kept));
        end
        $display("MEASURED %s seed=%0d sub=%0d rank=%0d commit_cycle=%0d window_before=%0d passed_after=%0d buckets_after=%0d",
                 name, seed, s, r, commit, window_before, after, last - k1 + 1);
        if (window_before < 2) fail($sformatf("the window held only %0d activates when the limit was zeroed", window_before));
        if (after == 0) fail("the rank never passed again at limit 1");
      end
      check_activity();
    endtask
  endclass

  // BW_CAP: read and write rates and bursts against RATE and DEPTH
  class test_bw_cap extends tq_thr_test;
    bit full_burst;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      cfg.p_row_hit = 90;
      cfg.p_ap = 5;
      cfg.p_write = 45;
    endfunction

    // Reads capped first, then writes, the other kind left at the full rate. PULLIN_TIMEOUT and
    // the temperature source stay at their reset state, so ranks owe refresh at the halved interval.
    virtual task body();
      base_setup();
      reg_write(REG_MODE, 1 << MODE_BWCAP);
      env.start_traffic();
      run_for(200);
      for (int k = 0; k < 2; k++) begin
        int rate[NUM_SUBCH], depth[NUM_SUBCH];
        longint start, stop;
        cfg.p_write = k == 0 ? 20 : 80;
        for (int s = 0; s < NUM_SUBCH; s++) begin
          rate[s] = $urandom_range(64, 16);
          depth[s] = $urandom_range(12, 2);
          reg_write((k == 0 ? REG_RD_CAP0 : REG_WR_CAP0) + 12'(4 * s), {6'h0, 10'(depth[s]), 6'h0, 10'(rate[s])});
          reg_write((k == 0 ? REG_WR_CAP0 : REG_RD_CAP0) + 12'(4 * s), {6'h0, 10'd64, 6'h0, 10'd512});
        end
        reg_commit();
        start = env.commit_cycle + 8;
        env.model.clear_columns();
        run_for(6000);
        stop = env.cycle - 2;
        for (int s = 0; s < NUM_SUBCH; s++) measure(s, k, rate[s], depth[s], start, stop);
      end
      env.drain_traffic();
      if (!full_burst) fail("no read or write burst reached its credit depth");
      check_activity();
    endtask

    // Every pass is charged and the debt is repaid, so over any interval the passes are at most
    // R * T / 256 + D plus the urgent and forced passes. The first burst after the commit takes the
    // full depth. Counting starts once the tighter rate has reached the credit.
    task measure(int s, int k, int rate, int depth, longint start, longint stop);
      real unexplained, per_cycle;
      string kind = k == 0 ? "read" : "write";
      void'(credit_bound("bw_cap", s, k, rate, depth, start, stop, unexplained, per_cycle));
      if (per_cycle < real'(rate) / 256.0 * 0.85)
        fail($sformatf("sub %0d %s rate %0.4f, the cap %0.4f never bound", s, kind, per_cycle, real'(rate) / 256.0));
      if (unexplained >= depth - 1) full_burst = 1'b1;
    endtask
  endclass

  // MODE_CHANGE: every ordered pair of static budget, bandwidth cap, power cap, thermal and
  // emergency under saturating traffic; after a change the window counts rise by at most the ramp
  class test_mode_change extends tq_thr_test;
    localparam int NUM_STATES = 5;  // budget, bandwidth, power, thermal, emergency
    localparam int ACT_STEP = 4;
    int order[] = '{0, 1, 0, 2, 0, 3, 0, 4, 1, 2, 1, 3, 1, 4, 2, 3, 2, 4, 3, 4, 0};
    int rank_eff[NUM_STATES], subch_eff[NUM_STATES], chan_eff[NUM_STATES];
    string names[NUM_STATES] = '{"budget", "bwcap", "pwrcap", "thermal", "emergency"};
    int phase_cycles = 1800;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      int c, share = 1;
      int rank_lim = $urandom_range(28, 20), subch_lim = $urandom_range(90, 70), chan_lim = $urandom_range(160, 130);
      int therm_lim = $urandom_range(18, 12), emer_lim = $urandom_range(10, 6);
      // The power cap runs at a safe budget above any charge, so its credit never binds and the
      // model stays exact
      int safe_budget = 'hFFFF;
      bit first_seen[NUM_STATES];
      base_setup();
      c = ceiling_c();
      reg_write(REG_RAMP, {6'h0, 10'd16, 16'(ACT_STEP)});
      set_all_limits(rank_lim, subch_lim, chan_lim, share);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        reg_write(REG_RD_CAP0 + 12'(4 * s), {6'h0, 10'd8, 6'h0, 10'd96});
        reg_write(REG_WR_CAP0 + 12'(4 * s), {6'h0, 10'd8, 6'h0, 10'd64});
      end
      pin_budget(safe_budget);
      reg_write(REG_THERM_CFG, {13'h0, 3'd2, 16'h0020});
      reg_write(REG_THERM_ACT_LIMIT0 + 12'd4, therm_lim);
      reg_write(REG_THERM_COL_RATE0 + 12'd4, {6'h0, 10'd96, 6'h0, 10'd128});
      reg_write(REG_EMER_CFG, 1);
      reg_write(REG_EMER_ACT_LIMIT, emer_lim);
      reg_write(REG_EMER_COL_RATE, {6'h0, 10'd32, 6'h0, 10'd32});

      // effective limits of each state; the power cap sets no activate limit
      rank_eff = '{rank_lim, c, c, therm_lim, emer_lim};
      subch_eff = '{subch_lim, 2 * c, 2 * c, 2 * c, 4 * emer_lim};
      chan_eff = '{chan_lim, 4 * c, 4 * c, 4 * c, 8 * emer_lim};

      reg_write(REG_MODE, mode_of(order[0]));
      reg_commit();
      env.start_traffic();
      run_for(phase_cycles);
      foreach (first_seen[i]) first_seen[i] = 1'b0;
      for (int i = 1; i < order.size() && !env.stop; i++) change(order[i-1], order[i]);
      env.drain_traffic();
      check_activity();
    endtask

    function bit [3:0] mode_of(int state);
      return state == 4 ? 4'h0 : 4'(1 << state);
    endfunction

    // The emergency state is the pin with MODE 0; leaving it, the new MODE is committed first and
    // the pin released after, so the release is the change
    task change(int from, int to);
      longint at, first, last;
      $display("INFO %s change %s -> %s in cycle %0d", name, names[from], names[to], env.cycle);
      if (to == 4) begin
        pwr_vif.emergency = 1'b1;
        at = env.cycle;
        reg_write(REG_MODE, 0);
        reg_commit();
      end else if (from == 4) begin
        reg_write(REG_MODE, mode_of(to));
        reg_commit();
        env.wait_cycles(1);
        pwr_vif.emergency = 1'b0;
        at = env.cycle;
      end else begin
        reg_write(REG_MODE, mode_of(to));
        reg_commit();
        at = env.commit_cycle;
      end
      run_for(phase_cycles);
      first = env.model.bucket_of(at);
      last = bucket_now() - 1;
      check_ramp(from, to, first, last);
    endtask

    task check_ramp(int from, int to, longint first, longint last);
      int worst_rank = 0, worst_subch = 0, worst_chan = 0;
      for (longint k = first; k <= last; k++) begin
        longint ramp = (k - first + 1) * ACT_STEP;
        for (int s = 0; s < NUM_SUBCH; s++) begin
          for (int r = 0; r < NUM_RANKS; r++)
            worst_rank = over(worst_rank, env.model.window_acts(s, r, k), rank_eff[from], rank_eff[to], ramp, 0,
                              $sformatf("rank %0d.%0d", s, r), from, to, k);
          worst_subch = over(worst_subch, env.model.window_acts(s, -1, k), subch_eff[from], subch_eff[to], ramp,
                             NUM_RANKS, $sformatf("subchannel %0d", s), from, to, k);
        end
        worst_chan = over(worst_chan, env.model.window_acts(-1, -1, k), chan_eff[from], chan_eff[to], ramp,
                          NUM_RANKS_TOTAL, "channel", from, to, k);
      end
      $display("MEASURED %s seed=%0d %s->%s rank_limit=%0d->%0d most_over_old_rank=%0d subch=%0d chan=%0d buckets=%0d",
               name, seed, names[from], names[to], rank_eff[from], rank_eff[to], worst_rank, worst_subch, worst_chan,
               last - first + 1);
    endtask

    // A window after the change may hold the old limit plus one ramp step per bucket, and never
    // more than the larger of the two limits; minimum-share passes come on top
    function int over(int worst, int count, int old_lim, int new_lim, longint ramp, int shares, string what,
                      int from, int to, longint k);
      longint bound = old_lim + ramp;
      if (bound > (old_lim > new_lim ? old_lim : new_lim)) bound = old_lim > new_lim ? old_lim : new_lim;
      bound += shares;
      if (count > bound)
        fail($sformatf("%s->%s: %s passed %0d activates in the window of bucket %0d, bound %0d", names[from],
                       names[to], what, count, k, bound));
      return count - old_lim > worst ? count - old_lim : worst;
    endfunction
  endclass

  // STARVE: the longest wait under each throttle, with a short starvation bound
  class test_starve extends tq_thr_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      cfg.p_row_hit = 40;
      cfg.watchdog = 6000;
    endfunction

    virtual task body();
      string names[5] = '{"budget", "bwcap", "pwrcap", "thermal", "emergency"};
      int bound = 16 * $urandom_range(8, 3);
      base_setup(bound);
      set_all_limits(2, 512, 1024, 1);

      // caps of 24 and 22 keep ceil(1024 / rate) at 47 or less, so the sanitizer keeps the bound
      for (int s = 0; s < NUM_SUBCH; s++) begin
        reg_write(REG_RD_CAP0 + 12'(4 * s), {6'h0, 10'd2, 6'h0, 10'd24});
        reg_write(REG_WR_CAP0 + 12'(4 * s), {6'h0, 10'd2, 6'h0, 10'd22});
      end
      // The power cap's budget is pinned at 256 mW, so its credit withholds in every period
      pin_budget('h0100);
      reg_write(REG_THERM_CFG, {13'h0, 3'd4, 16'h0020});
      reg_write(REG_THERM_ACT_LIMIT0 + 12'd12, 2);
      reg_write(REG_THERM_COL_RATE0 + 12'd12, {6'h0, 10'd4, 6'h0, 10'd4});
      reg_write(REG_EMER_ACT_LIMIT, 1);
      reg_write(REG_EMER_COL_RATE, {6'h0, 10'd4, 6'h0, 10'd4});
      reg_write(REG_MODE, 0);
      reg_commit();
      if (active(REG_STARVE_BOUND, 0, 16) != bound)
        fail($sformatf("active STARVE_BOUND reads %0d, programmed %0d", active(REG_STARVE_BOUND, 0, 16), bound));
      env.start_traffic();
      for (int phase = 0; phase < 5 && !env.stop; phase++) begin
        longint forced_before[3], over_before = env.over_bound;
        foreach (forced_before[k]) begin
          forced_before[k] = forced(k);
          env.max_wait[k] = 0;
          env.max_throttle_wait[k] = 0;
        end
        // The model does not know the energy credit, which stays in force after the power cap
        // while its refill ramps up, so from the power-cap phase on the block's accepts steer it
        // and only the leave-outs the credit may not make are errors
        if (phase == MODE_PWRCAP) begin
          cfg.exact = 1'b0;
          env.model.credit_only = 1'b1;
        end
        if (phase == 4) pwr_vif.emergency = 1'b1;
        else begin
          reg_write(REG_MODE, 1 << phase);
          reg_commit();
        end
        run_for(4000);
        if (phase == 4) begin
          pwr_vif.emergency = 1'b0;
          reg_write(REG_MODE, 0);
          reg_commit();
        end
        $display("MEASURED %s seed=%0d throttle=%s starve_bound=%0d longest_wait_from_first_offer act=%0d rd=%0d wr=%0d from_first_throttle act=%0d rd=%0d wr=%0d forced act=%0d rd=%0d wr=%0d",
                 name, seed, names[phase], bound, env.max_wait[0], env.max_wait[1], env.max_wait[2],
                 env.max_throttle_wait[0], env.max_throttle_wait[1], env.max_throttle_wait[2],
                 forced(0) - forced_before[0], forced(1) - forced_before[1], forced(2) - forced_before[2]);
        if (forced(0) + forced(1) + forced(2) == forced_before[0] + forced_before[1] + forced_before[2])
          fail($sformatf("the starvation guard never forced a pass under the %s throttle", names[phase]));
        if (env.over_bound != over_before)
          fail($sformatf("%0d commands throttled past the bound under the %s throttle", env.over_bound - over_before, names[phase]));
      end
      env.drain_traffic();
      check_activity();
      $display("MEASURED %s seed=%0d credit_leave_outs=%0d credit_errors=%0d pass_errors=%0d share_checked=%0d share_errors=%0d",
               name, seed, env.model.credit_left_total(), env.model.credit_errors, env.model.pass_errors,
               env.model.share_checked, env.model.share_errors);
      if (env.model.credit_left_total() == 0) fail("the energy credit withheld nothing at a budget of 256 mW");
      if (env.model.credit_errors + env.model.pass_errors + env.model.share_errors != 0)
        fail("leave-outs or passes under the power cap that the model cannot explain by the energy credit");
    endtask
  endclass

  // TRANSPARENCY_MODES: every mode enabled, no limit binding, not one command delayed
  class test_transparency_modes extends tq_thr_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
      bucket_len = 64;
    endfunction

    virtual function void configure();
      super.configure();
      cfg.p_row_hit = 40;
      cfg.p_ap = 30;
      cfg.p_unknown = 3;
      cfg.p_nop = 3;
      if (seed % 2 == 0) cfg.set_loose(32, 8, 13);
    endfunction

    virtual task body();
      longint thr;
      base_setup(1024);
      // A budget pinned at full scale refills more than any cycle can charge
      pin_budget('hFFFF);
      reg_write(REG_THERM_CFG, {13'h0, 3'd0, 16'h0020});
      reg_write(REG_MODE, 4'hF);
      reg_commit();
      env.start_traffic();
      run_for(8000);
      env.drain_traffic();
      thr = throttled(0) + throttled(1) + throttled(2) + forced(0) + forced(1) + forced(2);
      $display("MEASURED %s seed=%0d mode=F delayed=%0d throttled_by_model=%0d passes=%0d", name, seed,
               env.sb.delayed, thr, env.e2e.accepted);
      if (env.sb.delayed != 0) fail($sformatf("%0d commands delayed with every mode on and no limit binding", env.sb.delayed));
      if (thr != 0) fail($sformatf("the model throttled %0d commands with no limit binding", thr));
      if (env.sb.throttled != 0) fail($sformatf("%0d commands withheld with no limit binding", env.sb.throttled));
    endtask
  endclass

  // THROTTLE_CAPS: the static budget and the bandwidth cap at once, both binding under saturating
  // traffic, so activates, reads and writes are withheld in large numbers. +power_cap=<mW> adds
  // MODE bit 2 with that SAFE_BUDGET and no power source.
  class test_throttle_caps extends tq_thr_test;
    localparam int MIN_LEAVE_OUTS = 500;  // throttle leave-outs of each kind
    int power_cap = -1;
    longint withheld_beyond[3], passed_beyond, forced_left, judged;

    // decision facts of the next offer, taken before the step that closes it
    tq_offer next;
    outcome_e fixed[NUM_SUBCH][NUM_CAND];
    bit free_of_throttle[NUM_SUBCH][NUM_CAND];
    bit may_force[NUM_SUBCH][NUM_CAND];
    int tenant[NUM_SUBCH][NUM_CAND];
    bit permit[NUM_SUBCH][NUM_CAND][NUM_PASS+1][NUM_PASS+1];  // by n and m

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    // The model holds no energy credit, so with the power cap only the checks that do not depend
    // on throttle decisions stay on.
    virtual function void configure();
      super.configure();
      cfg.p_row_hit = 85;
      cfg.p_ap = 10;
      cfg.p_write = 40;
      if ($value$plusargs("power_cap=%d", power_cap)) cfg.exact = 1'b0;
    endfunction

    virtual task body();
      int rank_lim = $urandom_range(12, 8), subch_lim = $urandom_range(20, 14), chan_lim = $urandom_range(32, 24);
      int rank_lims[NUM_SUBCH][NUM_RANKS], subch_lims[NUM_SUBCH];
      int rd_rate[NUM_SUBCH], rd_depth[NUM_SUBCH], wr_rate[NUM_SUBCH], wr_depth[NUM_SUBCH];
      int most_share, most_forced;
      longint first, start, stop, leave[3], forced_n[3];
      bit [3:0] mode = (1 << MODE_BUDGET) | (1 << MODE_BWCAP);
      real unexplained, per_cycle;

      base_setup(16 * $urandom_range(16, 8));
      set_all_limits(rank_lim, subch_lim, chan_lim, 1);
      foreach (rank_lims[s, r]) rank_lims[s][r] = rank_lim;
      foreach (subch_lims[s]) subch_lims[s] = subch_lim;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        rd_rate[s] = $urandom_range(32, 20);
        rd_depth[s] = $urandom_range(4, 2);
        wr_rate[s] = $urandom_range(24, 12);
        wr_depth[s] = $urandom_range(4, 2);
        reg_write(REG_RD_CAP0 + 12'(4 * s), {6'h0, 10'(rd_depth[s]), 6'h0, 10'(rd_rate[s])});
        reg_write(REG_WR_CAP0 + 12'(4 * s), {6'h0, 10'(wr_depth[s]), 6'h0, 10'(wr_rate[s])});
      end
      // The power cap's budget is pinned, and the model checks every leave-out it puts down to the
      // credit against the classes the credit may not hold back
      if (power_cap >= 0) begin
        mode |= 1 << MODE_PWRCAP;
        env.model.credit_only = 1'b1;
        pin_budget(power_cap);
      end
      reg_write(REG_MODE, mode);
      reg_commit();
      env.starve_bound = active(REG_STARVE_BOUND, 0, 16);
      $display("INFO %s seed=%0d MODE=%h rank=%0d subch=%0d chan=%0d rd_rate=%0d/%0d wr_rate=%0d/%0d starve_bound=%0d power_cap=%0d",
               name, seed, mode, rank_lim, subch_lim, chan_lim, rd_rate[0], rd_rate[1], wr_rate[0], wr_rate[1],
               env.starve_bound, power_cap);

      foreach (leave[k]) begin
        leave[k] = throttled(k);
        forced_n[k] = forced(k);
      end
      fork
        watch();
      join_none
      env.model.clear_columns();
      first = bucket_now() + NUM_BUCKETS + 1;
      start = env.cycle;
      env.start_traffic();
      run_for(10000);
      stop = env.cycle - 2;
      env.drain_traffic();
      foreach (leave[k]) begin
        leave[k] = throttled(k) - leave[k];
        forced_n[k] = forced(k) - forced_n[k];
      end

      // BOUNDS OF THE CAPS
      // The forced and minimum-share terms of the bounds are the model's, so they need the exact run.
      if (cfg.exact) begin
        void'(window_bound("caps", rank_lims, subch_lims, chan_lim, 1, first, bucket_now() - 1, most_share,
                           most_forced));
        for (int s = 0; s < NUM_SUBCH; s++) begin
          void'(credit_bound("caps", s, 0, rd_rate[s], rd_depth[s], start, stop, unexplained, per_cycle));
          void'(credit_bound("caps", s, 1, wr_rate[s], wr_depth[s], start, stop, unexplained, per_cycle));
        end
      end

      // LEAVE-OUTS
      $display("MEASURED %s seed=%0d throttle_leave_outs=%0d act=%0d rd=%0d wr=%0d forced act=%0d rd=%0d wr=%0d over_starve_bound=%0d",
               name, seed, leave[0] + leave[1] + leave[2], leave[0], leave[1], leave[2], forced_n[0], forced_n[1],
               forced_n[2], env.over_bound);
      $display("MEASURED %s seed=%0d candidates_judged=%0d credit_withholds=%0d act=%0d rd=%0d wr=%0d passed_beyond_model=%0d forced_left_out=%0d",
               name, seed, judged, withheld_beyond[0] + withheld_beyond[1] + withheld_beyond[2], withheld_beyond[0],
               withheld_beyond[1], withheld_beyond[2], passed_beyond, forced_left);
      foreach (leave[k])
        if (leave[k] < MIN_LEAVE_OUTS)
          fail($sformatf("only %0d throttle leave-outs of kind %0d, fewer than %0d", leave[k], k, MIN_LEAVE_OUTS));
      if (judged == 0) fail("no candidate was judged against the model's permits");
      if (cfg.exact) begin
        if (withheld_beyond[0] + withheld_beyond[1] + withheld_beyond[2] + passed_beyond + forced_left != 0)
          fail("the judgement against the model's permits disagrees with the cycle-exact comparison");
        if (env.over_bound != 0) fail($sformatf("%0d commands throttled past the starvation bound", env.over_bound));
      end else begin
        $display("MEASURED %s seed=%0d credit_leave_outs=%0d credit_errors=%0d pass_errors=%0d", name, seed,
                 env.model.credit_left_total(), env.model.credit_errors, env.model.pass_errors);
        if (withheld_beyond[0] + withheld_beyond[1] + withheld_beyond[2] == 0)
          fail("the power cap withheld nothing beyond the static budget and the bandwidth cap");
        if (env.model.credit_errors + env.model.pass_errors != 0)
          fail("leave-outs or passes that the energy credit cannot explain");
      end
    endtask

    // WITHHOLDS BEYOND THE MODEL
    // Each offer is judged candidate by candidate on the model's permits, taken before the step
    // that closes the decision, with the block's own accepts standing for the earlier candidates.
    // A leave-out that the model passes comes from a throttle the model does not hold, which under
    // the power cap is the energy credit.
    task watch();
      forever begin
        @(env.tick);
        if (next != null) judge(next, vif.sched_accept);
        take_facts();
      end
    endtask

    // The next step closes decision d = cycle - 1 on the offer of cycle d - 2
    function void take_facts();
      tq_cmd_ref_model m = env.model;
      longint d = env.cycle - 1;
      int n = m.offer_n + 1;
      next = null;
      if (env.cycle <= LATENCY || !m.high(d) || !m.high(d - 1) || m.n_cycle + 1 < 3) return;
      if (!m.offers.exists(d - 2) || !m.offers[d - 2].rst_n) return;
      next = m.offers[d - 2];
      m.fill_permits();
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int j = 0; j < NUM_CAND; j++) begin
          cmd_class_e cls = tq_decode(next.ca0[s][j]);
          int rank = int'(next.cs[s][j]);
          int bg = int'(next.ca0[s][j][CA_BG_LSB+:BG_W]);
          int bank = BANKS_PER_BG * bg + int'(next.ca0[s][j][CA_BA_LSB+:BA_W]);
          logic [NUM_BANKS-1:0] scope = tq_scope(cls, next.ca0[s][j]);
          longint t = 8 * longint'(n - 1) + longint'(next.slot[s][j]);
          bit held = 1'b0;
          for (int b = 0; b < NUM_BANKS; b++)
            if (scope[b] && m.hold_n[s][rank][b] < n && m.hold_n[s][rank][b] >= n - 3) held = 1'b1;
          fixed[s][j] = OUT_NONE;
          if (!next.valid[s][j]) continue;
          if (n <= 3) fixed[s][j] = OUT_RESET;
          else if (held) fixed[s][j] = OUT_HELD;
          else if (cls == CLS_ACT && t < m.first_legal(s, rank, bg)) fixed[s][j] = OUT_TIMING;
          else if (cls == CLS_ACT && m.perm[s].raa_block[rank][bank]) fixed[s][j] = OUT_RAA;
          free_of_throttle[s][j] = tq_exempt_class(cls) || (cls inside {CLS_RD, CLS_WR} && m.perm[s].urgent[rank]);
          may_force[s][j] = m.age[s][rank][bank] >= 4;
          tenant[s][j] = m.candidate_tenant(next, s, j);
          for (int k = 1; k <= NUM_PASS; k++)
            for (int q = 1; q <= NUM_PASS; q++)
              permit[s][j][k][q] = m.perm[s].permits(cls, rank, k, tenant[s][j], q, cls == CLS_ACT ? bank : -1);
        end
      end
    endfunction

    function void judge(tq_offer o, logic [NUM_SUBCH-1:0][NUM_CAND-1:0] accept);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        int passed = 0;
        int n_kind[3];
        int n_tenant[NUM_TENANTS];
        bit act_rank[NUM_RANKS];
        logic [NUM_BANKS-1:0] left_scope[NUM_RANKS];
        n_kind = '{0, 0, 0};
        foreach (n_tenant[u]) n_tenant[u] = 0;
        foreach (act_rank[r]) begin
          act_rank[r] = 1'b0;
          left_scope[r] = '0;
        end
        for (int j = 0; j < NUM_CAND; j++) begin
          cmd_class_e cls;
          int rank, kind;
          logic [NUM_BANKS-1:0] scope;
          outcome_e out;
          bit acc = accept[s][j] === 1'b1;
          if (!o.valid[s][j]) continue;
          cls = tq_decode(o.ca0[s][j]);
          rank = int'(o.cs[s][j]);
          scope = tq_scope(cls, o.ca0[s][j]);
          kind = cls == CLS_ACT ? 0 : cls == CLS_RD ? 1 : 2;
          if (fixed[s][j] != OUT_NONE) out = fixed[s][j];
          else if ((left_scope[rank] & scope) != '0) out = OUT_ORDER;
          else if (passed >= NUM_PASS) out = OUT_WIDTH;
          else if (cls == CLS_ACT && act_rank[rank]) out = OUT_TIMING;
          else if (!free_of_throttle[s][j] &&
                   !permit[s][j][n_kind[kind] + 1][n_tenant[tenant[s][j]] < NUM_PASS ? n_tenant[tenant[s][j]] + 1 : NUM_PASS])
            out = may_force[s][j] ? OUT_PASS_FORCED : OUT_THROTTLE;
          else out = OUT_PASS;
          judged++;
          if (acc && !(out inside {OUT_PASS, OUT_PASS_FORCED})) passed_beyond++;
          if (!acc && out == OUT_PASS) withheld_beyond[kind]++;
          if (!acc && out == OUT_PASS_FORCED) forced_left++;
          if (acc) begin
            passed++;
            if (cls == CLS_ACT) begin
              act_rank[rank] = 1'b1;
              n_tenant[tenant[s][j]]++;
            end
            if (!tq_exempt_class(cls)) n_kind[kind]++;
          end else begin
            left_scope[rank] |= scope;
          end
        end
      end
    endfunction
  endclass

  // THROTTLE_CREDIT: throttle_caps with the energy credit of the power cap binding on top, at a
  // budget pinned at 200 mW unless +power_cap=<mW> gives another
  class test_throttle_credit extends test_throttle_caps;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      if (power_cap < 0) power_cap = 200;
      cfg.exact = 1'b0;
    endfunction
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_path_random t1;
    test_faw_boundary t2;
    test_width_hold_replay t3;
    test_reset_mid_traffic t4;
    test_self_refresh_exit t5;
    test_decode_classes t6;
    test_transparency t7;
    test_throughput t8;
    test_act_limits t9;
    test_min_share t10;
    test_split_r4 t11;
    test_zero_budget t12;
    test_bw_cap t13;
    test_mode_change t14;
    test_starve t15;
    test_transparency_modes t16;
    test_throttle_caps t17;
    test_throttle_credit t18;
    case (name)
      "path_random": begin t1 = new(name, vif, avif, seed); return t1; end
      "faw_boundary": begin t2 = new(name, vif, avif, seed); return t2; end
      "width_hold_replay": begin t3 = new(name, vif, avif, seed); return t3; end
      "reset_mid_traffic": begin t4 = new(name, vif, avif, seed); return t4; end
      "self_refresh_exit": begin t5 = new(name, vif, avif, seed); return t5; end
      "decode_classes": begin t6 = new(name, vif, avif, seed); return t6; end
      "transparency": begin t7 = new(name, vif, avif, seed); return t7; end
      "throughput": begin t8 = new(name, vif, avif, seed); return t8; end
      "act_limits": begin t9 = new(name, vif, avif, seed); return t9; end
      "min_share": begin t10 = new(name, vif, avif, seed); return t10; end
      "split_r4": begin t11 = new(name, vif, avif, seed); return t11; end
      "zero_budget": begin t12 = new(name, vif, avif, seed); return t12; end
      "bw_cap": begin t13 = new(name, vif, avif, seed); return t13; end
      "mode_change": begin t14 = new(name, vif, avif, seed); return t14; end
      "starve": begin t15 = new(name, vif, avif, seed); return t15; end
      "transparency_modes": begin t16 = new(name, vif, avif, seed); return t16; end
      "throttle_caps": begin t17 = new(name, vif, avif, seed); return t17; end
      "throttle_credit": begin t18 = new(name, vif, avif, seed); return t18; end
      default: return null;
    endcase
  endfunction
endpackage
