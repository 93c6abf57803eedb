package tq_therm_test_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_apb_pkg::*;
  import tq_top_test_pkg::*;
  import tq_pwr_env_pkg::*;

  // BASE TEST
  // Both DIMMs come back from the lost state at a temperature that the filters have not seen.
  // From the first smoothed value on, STATUS must show the step of that temperature and TEMP_FILT
  // that temperature, with no value in between.
  class tq_therm_test extends tq_top_test;
    localparam int SAFE_STEP = 1;
    localparam int HYST = 'h20;
    localparam int BAD_RUN = 4;
    localparam int FILT_TOLERANCE = 8;  // 0.5 C, over ten times the sample noise
    // The step may still read SAFE_STEP from the cycle the lost flag falls until the first sample
    // judged after it, four cycles later. Reads are dated by their last cycle, hence the margin.
    localparam int SAFE_WINDOW = 8;

    int up[THERM_STEPS] = '{'h500, 'h550, 'h5A0, 'h5F0};
    int good_run;
    int stale = 32768;
    tq_pwr_env pwr;
    longint reads, wrong_steps, wrong_filt;

    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
      good_run = (seed % 2 == 1) ? 8 : 3;
    endfunction

    // Permits follow the thermal steps, so only the end-to-end checks run
    virtual function void configure();
      cfg.exact = 1'b0;
      cfg.budget_cycles = 2_000_000;
      cfg.density = 2;
      cfg.p_full = 50;
      cfg.req_rate = 60;
      cfg.p_row_hit = 0;
      cfg.p_ap = 100;
      cfg.p_pd = 0;
      cfg.p_sr = 0;
    endfunction

    function longint now();
      return pwr.cycle;
    endfunction

    task start();
      pwr = new(env, vif, pwr_vif);
      fork
        pwr.run();
      join_none
      pwr.wait_cycles(1);
      pwr.sync_hot = 1'b1;
    endtask

    task program_thermal();
      for (int j = 0; j < THERM_STEPS; j++) reg_write(REG_THERM_UP0 + 12'(4 * j), 32'(up[j]));
      reg_write(REG_THERM_CFG, {13'd0, 3'(SAFE_STEP), 16'(HYST)});
      reg_write(REG_TT_RUNS, {16'd0, 8'(good_run), 8'(BAD_RUN)});
      reg_write(REG_TT_TIMING, {8'd0, 8'd255, 16'(stale)});
      reg_write(REG_STARVE_BOUND, 32'hFFFF);
      reg_commit();
      pwr.therm.up = up;
      pwr.therm.hyst = HYST;
      pwr.therm.safe_step = SAFE_STEP;
      pwr.therm.good_run = good_run;
      pwr.therm.bad_run = BAD_RUN;
      pwr.therm.stale = stale;
    endtask

    task traffic();
      fork
        env.run_traffic(64'd2_000_000);
      join_none
    endtask

    task finish();
      $display("MEASURED %s seed=%0d good_run=%0d status_reads=%0d wrong_steps=%0d wrong_temp_filt=%0d",
               name, seed, good_run, reads, wrong_steps, wrong_filt);
      env.stop = 1'b1;
      pwr.wait_cycles(200);
    endtask

    // Step of a DIMM held at temp_c, judged from SAFE_STEP by the rule of the thermal unit
    function int step_for(real temp_c);
      int t = int'(temp_c * 16.0);
      int rise = 0, fall = 0;
      for (int j = 1; j <= THERM_STEPS; j++) begin
        if (t >= up[j-1]) rise = j;
        if (t >= up[j-1] - HYST) fall = j;
      end
      fall = (fall < SAFE_STEP) ? fall : SAFE_STEP;
      return (rise > fall) ? rise : fall;
    endfunction

    function void set_temperature(int d, real temp_c);
      pwr.temp.temp_c[d] = temp_c;
      pwr.temp.steer_to(d, temp_c, 1.0);
    endfunction

    function bit near(int value, real temp_c);
      int target = int'(temp_c * 16.0);
      return value >= target - FILT_TOLERANCE && value <= target + FILT_TOLERANCE;
    endfunction

    function int status_step(bit [31:0] st, int d);
      return d == 0 ? int'(st[10:8]) : int'(st[14:12]);
    endfunction

    // Polls STATUS until both DIMMs read lost at SAFE_STEP
    task wait_lost(int limit);
      bit [31:0] st;
      longint stop_at = now() + limit;
      while (now() < stop_at) begin
        reg_read(REG_STATUS, st);
        if (st[5:4] == 2'b11 && status_step(st, 0) == SAFE_STEP && status_step(st, 1) == SAFE_STEP)
          return;
      end
      fail($sformatf("DIMMs not both lost at SAFE_STEP %0d within %0d cycles (STATUS=%h)", SAFE_STEP, limit,
                     st));
    endtask

    // Polls STATUS until both DIMMs are known and at the given steps
    task wait_known(int step0, int step1, int limit);
      bit [31:0] st;
      longint stop_at = now() + limit;
      while (now() < stop_at) begin
        reg_read(REG_STATUS, st);
        if (st[5:4] == 2'b00 && status_step(st, 0) == step0 && status_step(st, 1) == step1) return;
      end
      fail($sformatf("DIMMs not known at steps %0d and %0d within %0d cycles (STATUS=%h)", step0, step1,
                     limit, st));
    endtask

    // Follows both DIMMs from the lost state to their new temperatures. Every STATUS read shows
    // SAFE_STEP while the DIMM is lost, then the step of the new temperature. Every TEMP_FILT read
    // shows the old smoothed temperature until it shows the new one.
    task watch(real old_c[NUM_DIMMS], real new_c[NUM_DIMMS], int cycles);
      int expected[NUM_DIMMS];
      longint known_at[NUM_DIMMS];
      bit reached[NUM_DIMMS];
      bit moved[NUM_DIMMS];
      longint stop_at = now() + cycles;
      foreach (expected[d]) begin
        expected[d] = step_for(new_c[d]);
        known_at[d] = -1;
        reached[d] = 1'b0;
        moved[d] = 1'b0;
        $display("INFO %s DIMM %0d from %0.1f C to %0.1f C, expected step %0d", name, d, old_c[d], new_c[d],
                 expected[d]);
        if (expected[d] == SAFE_STEP) fail("the expected step equals SAFE_STEP, so the case proves nothing");
      end

      while (now() < stop_at) begin
        bit [31:0] st;
        bit [31:0] filt;
        longint first;

        first = now();
        reg_read(REG_STATUS, st);
        reads++;
        for (int d = 0; d < NUM_DIMMS; d++) begin
          int step = status_step(st, d);
          if (st[4+d]) begin
            if (known_at[d] >= 0) step_error(d, "lost again", step);
            else if (step != SAFE_STEP) step_error(d, "lost but not at SAFE_STEP", step);
            continue;
          end
          if (known_at[d] < 0) known_at[d] = now();
          if (step == expected[d]) reached[d] = 1'b1;
          else if (step != SAFE_STEP || reached[d] || first > known_at[d] + SAFE_WINDOW)
            step_error(d, $sformatf("known, expected step %0d", expected[d]), step);
        end

        reg_read(REG_TEMP_FILT, filt);
        for (int d = 0; d < NUM_DIMMS; d++) begin
          int value = int'($signed(filt[16*d+:16]));
          if (near(value, new_c[d])) moved[d] = 1'b1;
          else if (moved[d] || !near(value, old_c[d])) begin
            wrong_filt++;
            if (wrong_filt <= 10)
              fail($sformatf("cycle %0d: TEMP_FILT of DIMM %0d reads %0d, expected %0d (%0.1f C) or before that %0d",
                             now(), d, value, int'(new_c[d] * 16.0), new_c[d], int'(old_c[d] * 16.0)));
          end
        end
        pwr.wait_cycles($urandom_range(12, 1));
      end

      foreach (expected[d]) begin
        $display("MEASURED %s seed=%0d dimm=%0d expected_step=%0d known_after_watch_cycles=%0d reached=%0d", name,
                 seed, d, expected[d], known_at[d] < 0 ? -1 : known_at[d] - (stop_at - cycles), reached[d]);
        if (known_at[d] < 0) fail($sformatf("DIMM %0d still lost after %0d cycles", d, cycles));
        else if (!reached[d]) fail($sformatf("DIMM %0d never read step %0d", d, expected[d]));
        if (!moved[d]) fail($sformatf("TEMP_FILT of DIMM %0d never read %0.1f C", d, new_c[d]));
      end
    endtask

    function void step_error(int d, string what, int step);
      wrong_steps++;
      if (wrong_steps <= 10)
        fail($sformatf("cycle %0d: DIMM %0d %s, STATUS shows step %0d", now(), d, what, step));
    endfunction
  endclass

  // THERM_RESET_STEP: the first samples after reset put both DIMMs above a threshold
  class test_therm_reset_step extends tq_therm_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
    endfunction

    virtual task body();
      real old_c[NUM_DIMMS] = '{0.0, 0.0};
      real new_c[NUM_DIMMS] = '{92.0, 86.0};
      start();
      program_thermal();
      wait_lost(200);
      foreach (new_c[d]) set_temperature(d, new_c[d]);
      pwr.temp.enabled = 1'b1;
      traffic();
      watch(old_c, new_c, 2 * pwr.temp.interval * (good_run + 12) + 500);
      finish();
    endtask
  endclass

  // THERM_LOST_STEP: DIMM 0 is lost by a bad status run and DIMM 1 by silence, and both come back
  // warmer than they left
  class test_therm_lost_step extends tq_therm_test;
    function new(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif, int unsigned seed);
      super.new(name, vif, avif, seed);
      stale = 800;
    endfunction

    virtual task body();
      real old_c[NUM_DIMMS] = '{70.0, 70.0};
      real new_c[NUM_DIMMS] = '{92.0, 86.0};
      start();
      program_thermal();
      foreach (old_c[d]) set_temperature(d, old_c[d]);
      pwr.temp.enabled = 1'b1;
      traffic();
      wait_known(0, 0, 2 * pwr.temp.interval * (good_run + 4));
      pwr.wait_cycles(2 * pwr.temp.interval * 16);

      pwr.temp.bad[0] = 1'b1;
      pwr.temp.silent[1] = 1'b1;
      wait_lost(stale + 2 * pwr.temp.interval * (BAD_RUN + 2));
      foreach (new_c[d]) set_temperature(d, new_c[d]);
      pwr.temp.bad[0] = 1'b0;
      pwr.temp.silent[1] = 1'b0;
      watch(old_c, new_c, 2 * pwr.temp.interval * (good_run + 12) + 500);
      finish();
    endtask
  endclass

  function automatic tq_top_test create(string name, virtual tq_cmd_if vif, virtual tq_apb_if avif,
                                        int unsigned seed);
    test_therm_reset_step t1;
    test_therm_lost_step t2;
    case (name)
      "therm_reset_step": begin t1 = new(name, vif, avif, seed); return t1; end
      "therm_lost_step": begin t2 = new(name, vif, avif, seed); return t2; end
      default: return null;
    endcase
  endfunction
endpackage
