package tq_top_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;

  // Telemetry and emergency drivers, set by the testbench top before any test is built
  virtual tq_pwr_if pwr_vif;

  // BASE TEST
  class tq_top_test;
    string name;
    int unsigned seed;
    tq_cmd_cfg cfg;
    tq_cmd_env env;
    virtual tq_cmd_if vif;
    virtual tq_apb_if avif;
    tq_apb_agent apb;
    int errors;
    string cases = "dv/tests/cases";
    string case_index = "build/top/cases.txt";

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
      apb = new(avif);
      env.reset_at(0, len);
      fork
        env.run();
      join_none
      env.wait_cycles(len + 1);
      body();
      errors += env.finish(name);
    endtask

    // APB
    task reg_write(bit [11:0] addr, bit [31:0] data);
      bit slverr;
      @(posedge avif.clk);
      apb.write(addr, data, slverr);
      if (slverr) fail($sformatf("write of 0x%03h got PSLVERR", addr));
    endtask

    task reg_read(bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      @(posedge avif.clk);
      apb.read(addr, data, slverr);
      if (slverr) fail($sformatf("read of 0x%03h got PSLVERR", addr));
    endtask

    task reg_commit();
      int cycles;
      @(posedge avif.clk);
      apb.commit(cycles);
      if (cycles < 0) fail("commit did not complete");
      else $display("INFO %s commit took %0d cycles", name, cycles);
    endtask

    // Program TIMING with no traffic, check the active copy and hand the values to the model
    task program_timing(int faw, int rrd_s, int rrd_l, int exp_faw, int exp_rrd_s, int exp_rrd_l);
      bit [31:0] data;
      bit [31:0] wanted = {8'h0, 8'(exp_rrd_l), 8'(exp_rrd_s), 8'(exp_faw)};
      foreach (env.sched[s]) env.sched[s].enabled = 1'b0;
      env.wait_cycles(LATENCY + 1);
      reg_write(REG_TIMING, {8'h0, 8'(rrd_l), 8'(rrd_s), 8'(faw)});
      reg_commit();
      reg_read(REG_TIMING + ACTIVE_OFFSET, data);
      if (data !== wanted) fail($sformatf("active TIMING reads %h, expected %h", data, wanted));
      env.model.set_timing(exp_faw, exp_rrd_s, exp_rrd_l);
      env.wait_cycles(2);
    endtask

    task program_mode(bit [3:0] mode);
      bit [31:0] data;
      foreach (env.sched[s]) env.sched[s].enabled = 1'b0;
      env.wait_cycles(LATENCY + 1);
      reg_write(REG_MODE, {28'h0, mode});
      reg_commit();
      reg_read(REG_MODE + ACTIVE_OFFSET, data);
      if (data !== {28'h0, mode}) fail($sformatf("active MODE reads %h, expected %h", data, mode));
    endtask

    task play(string file);
      env.play({cases, "/", file});
    endtask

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
    bit [3:0] mode;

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
      mode = seed % 3 == 0 ? 4'($urandom_range(15, 1)) : 4'h0;
      $display("INFO %s density=%0d p_full=%0d p_idle=%0d req_rate=%0d p_write=%0d p_row_hit=%0d ref_lazy=%0d",
               name, cfg.density, cfg.p_full, cfg.p_idle, cfg.req_rate, cfg.p_write, cfg.p_row_hit, cfg.ref_lazy);
    endfunction

    virtual task body();
      if (mode != 0) begin
        $display("INFO %s MODE=%h", name, mode);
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
      play("top_faw_reset.txt");
      play("top_faw_default.txt");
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
      play_all("top_hold", n);
      play_all("protocol_", p);
      $display("INFO %s directed cases=%0d protocol cases=%0d", name, n, p);
      if (n == 0) fail("no top_hold case was found");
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
      play("top_reset_rd_pre.txt");
      fork
        env.run_traffic(cfg.traffic_cycles);
        inject();
      join
      $display("INFO %s resets=%0d with an offer in the first cycle after=%0d", name, env.resets,
               env.n_release_offers);
      if (env.n_release_offers < resets) fail("too few resets were followed at once by an offer");
    endtask

    task inject();
      env.wait_cycles(300);
      for (int i = 0; i < resets && !env.stop; i++) begin
        int len = i == 0 ? 1 : $urandom_range(20, 1);
        longint start = env.cycle + 1;
        env.reset_at(start, len);
        while (env.cycle < start + len) env.wait_cycles(1);
        check_apb_at_release();
        env.wait_cycles($urandom_range(900, 300));
      end
    endtask

    // Called at the falling edge of the last reset cycle: the read starts in the next cycle
    task check_apb_at_release();
      bit [31:0] id;
      fork
        reg_read(REG_ID, id);
        begin
          env.wait_cycles(1);
          if (avif.psel !== 1'b1 || env.release_cycle != env.cycle - 1)
            fail("the APB access did not start in the first cycle after reset");
        end
      join
      if (id !== ID_VALUE) fail($sformatf("ID read right after reset returned %h", id));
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
      play("top_sr_exit.txt");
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
      play("top_decode_classes.txt");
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
      if (seen == 0 || full * 100 < seen * 95) fail($sformatf("only %0d of %0d offers carried four candidates", full, seen));
      if (two != full) fail($sformatf("%0d of %0d full offers did not pass exactly two", full - two, full));
    endtask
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
    case (name)
      "path_random": begin t1 = new(name, vif, avif, seed); return t1; end
      "faw_boundary": begin t2 = new(name, vif, avif, seed); return t2; end
      "width_hold_replay": begin t3 = new(name, vif, avif, seed); return t3; end
      "reset_mid_traffic": begin t4 = new(name, vif, avif, seed); return t4; end
      "self_refresh_exit": begin t5 = new(name, vif, avif, seed); return t5; end
      "decode_classes": begin t6 = new(name, vif, avif, seed); return t6; end
      "transparency": begin t7 = new(name, vif, avif, seed); return t7; end
      "throughput": begin t8 = new(name, vif, avif, seed); return t8; end
      default: return null;
    endcase
  endfunction
endpackage
