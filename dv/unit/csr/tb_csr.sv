// Unit testbench of tq_csr: APB access, commit and sanitizer, timebase and interrupts.
module tb_csr;
  timeunit 1ns; timeprecision 1ps;

  import tq_pkg::*;
  import tb_csr_ref_pkg::*;

  localparam longint unsigned TWO_POW_32 = 64'd1 << 32;
  localparam int SANITIZE_MAX = 64;
  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int SHADOW_WORDS = (int'(SHADOW_LAST) - int'(SHADOW_BASE)) / 4 + 1;

  // CLOCK, RESET AND DUT
  logic        clk = 1'b0;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  always #1.5625 clk = ~clk;

  tq_cfg_if cfg_if ();
  tq_regbus_if stats_bus ();
  tq_telem_if telem_if ();
  tq_therm_if therm_if ();
  tq_loop_if loop_if ();

  tq_csr dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .cfg_if   (cfg_if.csr),
      .stats_bus(stats_bus.host),
      .telem_if (telem_if.unit),
      .therm_if (therm_if.unit),
      .loop_if  (loop_if.unit)
  );

  csr_ref ref_model;

  // BOOKKEEPING
  int seed = 1;
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  string test_name = "setup";

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d [%s]: %s", cycle, test_name, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("tb_csr seed %0d: FAIL (cycle limit reached in %s)", seed, test_name);
      $fatal(1, "cycle limit");
    end
  end

  // STIMULUS OF THE STATUS INPUTS
  always_comb begin
    telem_if.pwr_valid      = 1'b0;
    telem_if.pwr_mw         = '0;
    telem_if.src_switch     = 1'b0;
    telem_if.temp_valid     = '0;
    telem_if.temp           = '0;
    telem_if.temp_raw       = '0;
    telem_if.pt_reject      = '0;
    telem_if.tt_reject      = '0;
    telem_if.fallback       = 1'b0;
    therm_if.emergency_rise = 1'b0;
    therm_if.step_change    = '0;
    therm_if.pd_req         = '0;
    loop_if.budget          = '1;
  end

  logic [1:0] status_src;
  logic [1:0] status_lost;
  logic       status_emergency;
  logic [2:0] status_step0;
  logic [2:0] status_step1;
  logic       status_safe;
  logic       status_in_force;

  assign telem_if.pwr_src   = pwr_src_e'(status_src);
  assign telem_if.temp_lost = status_lost;
  assign therm_if.emergency = status_emergency;
  assign therm_if.step      = {status_step1, status_step0};
  assign loop_if.safe       = status_safe;
  assign loop_if.in_force   = status_in_force;

  task automatic status_at_rest();
    status_src       = 2'd2;
    status_lost      = 2'b11;
    status_emergency = 1'b0;
    status_step0     = '0;
    status_step1     = '0;
    status_safe      = 1'b0;
    status_in_force  = 1'b0;
  endtask

  function automatic bit [31:0] status_inputs();
    return {
      15'h0,
      status_in_force,
      status_safe,
      status_step1,
      1'b0,
      status_step0,
      2'b00,
      status_lost,
      status_src,
      status_emergency,
      1'b0
    };
  endfunction

  // STATISTICS BUS STUB
  // Answers after 0 to stub_delay_max cycles; 0 acknowledges in the request cycle.
  int          stub_delay_min = 0;
  int          stub_delay_max = 4;
  bit          stub_busy = 0;
  int          stub_wait = 0;
  logic [11:0] stub_addr;
  bit          stub_write;
  logic [31:0] stub_wdata;
  int          stub_requests = 0;
  int          cause_rate = 0;  // per thousand cycles
  int          cause_cycle = -1;  // forced cause pulse
  bit   [13:0] cause_bits;

  function automatic bit stub_error(logic [11:0] addr, bit write);
    if (addr inside {[12'h814 : 12'h81C], [12'h944 : 12'h95C], [12'h99C : 12'hBFC],
                     [12'hC10 : 12'hCFC]})
      return 1;
    if (write && (addr inside {[12'h8C0 : 12'h8DC], [12'h920 : 12'h93C], [12'h98C : 12'h990], 12'h998,
                               12'hC00, 12'hC08, 12'hC0C}))
      return 1;
    return 0;
  endfunction

  function automatic logic [31:0] stub_data(logic [11:0] addr);
    return {8'hA5, addr, ~addr};
  endfunction

  initial begin
    stats_bus.ack       = 1'b0;
    stats_bus.rdata     = '0;
    stats_bus.error     = 1'b0;
    stats_bus.irq_cause = '0;
  end

  always @(posedge clk) begin
    #0.2;
    stats_bus.ack       = 1'b0;
    stats_bus.rdata     = '0;
    stats_bus.error     = 1'b0;
    stats_bus.irq_cause = '0;
    if (rst_n && stats_bus.req) begin
      check(!stub_busy, "statistics request while one is open");
      stub_busy  = 1;
      stub_wait  = $urandom_range(stub_delay_max, stub_delay_min);
      stub_addr  = stats_bus.addr;
      stub_write = stats_bus.write;
      stub_wdata = stats_bus.wdata;
      stub_requests++;
    end
    if (rst_n && stub_busy) begin
      if (stub_wait == 0) begin
        stats_bus.ack   = 1'b1;
        stats_bus.error = stub_error(stub_addr, stub_write);
        stats_bus.rdata = stats_bus.error ? '0 : stub_data(stub_addr);
        stub_busy       = 0;
      end else begin
        stub_wait--;
      end
    end
    if (cause_rate > 0 && $urandom_range(999, 0) < cause_rate) begin
      stats_bus.irq_cause = 14'($urandom()) & 14'h3FFC;
    end
    if (cycle == cause_cycle) stats_bus.irq_cause |= cause_bits;
  end

  // TIMEBASE MODEL
  int tb_count = 0;
  int tb_bucket = 0;
  longint unsigned tb_seen = 0;
  int tb_len = 64;
  longint unsigned tb_windows = 16;
  int window_ends = 0;
  int period_ends = 0;
  int bucket_ends = 0;

  function automatic int cycles_to_end();
    return tb_len - 1 - tb_count;
  endfunction

  // CONFIGURATION CHECK
  // Every field of cfg_if.cfg against the register field of the same name in the reference.
  function automatic void cmp(string what, longint unsigned seen, longint unsigned expected);
    check(seen == expected, $sformatf("cfg.%s is 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  function automatic void check_cfg(cfg_t c);
    cmp("mode", c.mode, ref_model.active_field("MODE", "MODE"));
    cmp("bucket_len", c.bucket_len, ref_model.active_field("WINDOW", "BUCKET_LEN"));
    cmp("est_period", c.est_period, ref_model.active_field("EST_PERIOD", "PERIOD"));
    cmp("est_recip", c.est_recip, ref_model.recip);
    cmp("tfaw", c.tfaw, ref_model.active_field("TIMING", "TFAW"));
    cmp("trrd_s", c.trrd_s, ref_model.active_field("TIMING", "TRRD_S"));
    cmp("trrd_l", c.trrd_l, ref_model.active_field("TIMING", "TRRD_L"));
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        cmp($sformatf("rank_act_limit[%0d][%0d]", s, r), c.rank_act_limit[s][r],
            ref_model.active_field($sformatf("RANK_ACT_LIMIT%0d", s * 4 + r), "LIMIT"));
      end
      cmp("subch_act_limit", c.subch_act_limit[s], ref_model.active_field(
          $sformatf("SUBCH_ACT_LIMIT%0d", s), "LIMIT"));
      cmp("rd_rate", c.rd_rate[s], ref_model.active_field($sformatf("RD_CAP%0d", s), "RATE"));
      cmp("rd_depth", c.rd_depth[s], ref_model.active_field($sformatf("RD_CAP%0d", s), "DEPTH"));
      cmp("wr_rate", c.wr_rate[s], ref_model.active_field($sformatf("WR_CAP%0d", s), "RATE"));
      cmp("wr_depth", c.wr_depth[s], ref_model.active_field($sformatf("WR_CAP%0d", s), "DEPTH"));
    end
    cmp("chan_act_limit", c.chan_act_limit, ref_model.active_field("CHAN_ACT_LIMIT", "LIMIT"));
    cmp("min_share", c.min_share, ref_model.active_field("MIN_SHARE", "SHARE"));
    cmp("ramp_act", c.ramp_act, ref_model.active_field("RAMP", "ACT_STEP"));
    cmp("ramp_rate", c.ramp_rate, ref_model.active_field("RAMP", "RATE_STEP"));
    cmp("emer_filter", c.emer_filter, ref_model.active_field("EMER_CFG", "FILTER"));
    cmp("emer_act_limit", c.emer_act_limit, ref_model.active_field("EMER_ACT_LIMIT", "LIMIT"));
    cmp("emer_rd_rate", c.emer_rd_rate, ref_model.active_field("EMER_COL_RATE", "RD_RATE"));
    cmp("emer_wr_rate", c.emer_wr_rate, ref_model.active_field("EMER_COL_RATE", "WR_RATE"));
    cmp("starve_bound", c.starve_bound, ref_model.active_field("STARVE_BOUND", "BOUND"));
    cmp("trefi", c.trefi, ref_model.active_field("REF_CFG0", "TREFI"));
    cmp("postpone_limit", c.postpone_limit, ref_model.active_field("REF_CFG0", "POSTPONE"));
    cmp("pullin_limit", c.pullin_limit, ref_model.active_field("REF_CFG0", "PULLIN"));
    cmp("pullin_timeout", c.pullin_timeout, ref_model.active_field("REF_CFG1", "PULLIN_TIMEOUT"));
    cmp("raaimt", c.raaimt, ref_model.active_field("RAA_CFG0", "RAAIMT"));
    cmp("raammt", c.raammt, ref_model.active_field("RAA_CFG0", "RAAMMT"));
    cmp("raa_ref_dec", c.raa_ref_dec, ref_model.active_field("RAA_CFG1", "REF_DEC"));
    cmp("temp_high", c.temp_high, ref_model.active_field("TEMP_HIGH", "TEMP"));
    for (int k = 0; k < THERM_STEPS; k++) begin
      cmp($sformatf("therm_up[%0d]", k), c.therm_up[k], ref_model.active_field(
          $sformatf("THERM_UP%0d", k), "TEMP"));
      cmp($sformatf("therm_act_limit[%0d]", k), c.therm_act_limit[k], ref_model.active_field(
          $sformatf("THERM_ACT_LIMIT%0d", k), "LIMIT"));
      cmp($sformatf("therm_rd_rate[%0d]", k), c.therm_rd_rate[k], ref_model.active_field(
          $sformatf("THERM_COL_RATE%0d", k), "RD_RATE"));
      cmp($sformatf("therm_wr_rate[%0d]", k), c.therm_wr_rate[k], ref_model.active_field(
          $sformatf("THERM_COL_RATE%0d", k), "WR_RATE"));
    end
    cmp("therm_hyst", c.therm_hyst, ref_model.active_field("THERM_CFG", "HYST"));
    cmp("therm_safe_step", c.therm_safe_step, ref_model.active_field("THERM_CFG", "SAFE_STEP"));
    cmp("pwr_limit", c.pwr_limit, ref_model.active_field("PWR_LIMIT", "LIMIT"));
    cmp("kp", c.kp, ref_model.active_field("PI_GAIN", "KP"));
    cmp("ki", c.ki, ref_model.active_field("PI_GAIN", "KI"));
    cmp("setpoint_step", c.setpoint_step, ref_model.active_field("PI_CFG", "SETPOINT_STEP"));
    cmp("safe_budget", c.safe_budget, ref_model.active_field("PI_CFG", "SAFE_BUDGET"));
    cmp("budget_min", c.budget_min, ref_model.active_field("PI_LIMITS", "BUDGET_MIN"));
    cmp("budget_max", c.budget_max, ref_model.active_field("PI_LIMITS", "BUDGET_MAX"));
    cmp("pt_status_mask", c.pt_status_mask, ref_model.active_field("PT_STATUS_MASK", "MASK"));
    cmp("pt_min", c.pt_min, ref_model.active_field("PT_RANGE", "MIN"));
    cmp("pt_max", c.pt_max, ref_model.active_field("PT_RANGE", "MAX"));
    cmp("pt_slew", c.pt_slew, ref_model.active_field("PT_SLEW", "SLEW"));
    cmp("pt_stale", c.pt_stale, ref_model.active_field("PT_TIMING", "STALE"));
    cmp("pt_stuck", c.pt_stuck, ref_model.active_field("PT_TIMING", "STUCK"));
    cmp("pt_bad_run", c.pt_bad_run, ref_model.active_field("PT_RUNS", "BAD_RUN"));
    cmp("pt_good_run", c.pt_good_run, ref_model.active_field("PT_RUNS", "GOOD_RUN"));
    cmp("tt_status_mask", c.tt_status_mask, ref_model.active_field("TT_STATUS_MASK", "MASK"));
    cmp("tt_min", c.tt_min, ref_model.active_field("TT_RANGE", "MIN"));
    cmp("tt_max", c.tt_max, ref_model.active_field("TT_RANGE", "MAX"));
    cmp("tt_slew", c.tt_slew, ref_model.active_field("TT_SLEW", "SLEW"));
    cmp("tt_stale", c.tt_stale, ref_model.active_field("TT_TIMING", "STALE"));
    cmp("tt_stuck", c.tt_stuck, ref_model.active_field("TT_TIMING", "STUCK"));
    cmp("tt_bad_run", c.tt_bad_run, ref_model.active_field("TT_RUNS", "BAD_RUN"));
    cmp("tt_good_run", c.tt_good_run, ref_model.active_field("TT_RUNS", "GOOD_RUN"));
    cmp("ew_act", c.ew_act, ref_model.active_field("EW_CMD0", "ACT"));
    cmp("ew_rd", c.ew_rd, ref_model.active_field("EW_CMD0", "RD"));
    cmp("ew_wr", c.ew_wr, ref_model.active_field("EW_CMD1", "WR"));
    cmp("ew_ref_ab", c.ew_ref_ab, ref_model.active_field("EW_REF", "AB"));
    cmp("ew_ref_sb", c.ew_ref_sb, ref_model.active_field("EW_REF", "SB"));
    cmp("bg_active", c.bg_active, ref_model.active_field("EW_BG0", "ACTIVE"));
    cmp("bg_pd", c.bg_pd, ref_model.active_field("EW_BG0", "PD"));
    cmp("bg_sr", c.bg_sr, ref_model.active_field("EW_BG1", "SR"));
    cmp("pd_idle", c.pd_idle, ref_model.active_field("PD_IDLE", "CYCLES"));
    cmp("credit_depth", c.credit_depth, ref_model.active_field("CREDIT_CFG", "DEPTH"));
    cmp("budget_step", c.budget_step, ref_model.active_field("CREDIT_CFG", "BUDGET_STEP"));
    for (int k = 0; k < NUM_REQ_CLASSES; k++) begin
      cmp($sformatf("tenant_map[%0d]", k), c.tenant_map[k], (ref_model.active_field(
          $sformatf("TENANT_MAP%0d", k / 8), "CLASS") >> (4 * (k % 8))) & 'hF);
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      cmp($sformatf("tenant_act_limit[%0d]", t), c.tenant_act_limit[t], ref_model.active_field(
          $sformatf("TENANT_ACT_LIMIT%0d", t), "LIMIT"));
    end
    cmp("rh_hot", c.rh_hot, ref_model.active_field("RH_HOT", "HOT"));
    cmp("rh_gap", c.rh_gap, ref_model.active_field("RH_GAP", "GAP"));
    cmp("rh_burst", c.rh_burst, ref_model.active_field("RH_BURST", "BURST"));
  endfunction

  // MONITOR AND SCOREBOARD
  // Runs in the middle of every cycle, after the driver and the stub have set that cycle's inputs.
  bit          mon_open = 0;
  logic [11:0] mon_addr;
  bit          mon_write;
  logic [31:0] mon_wdata;
  logic [ 3:0] mon_strb;
  logic [ 2:0] mon_prot;
  bit   [31:0] mon_data;
  bit          mon_error;
  bit          mon_forward;
  int          mon_waits;
  int          mon_requests;
  int          request_cycle = -1;
  int          commit_cycle = -1;
  int          commits = 0;
  int          commit_latency_max = 0;
  int          commit_latency_min = 1 << 30;
  bit          cfg_due = 1;
  cfg_t        cfg_prev;
  bit          commit_prev = 0;
  bit          reset_prev = 1;
  bit          overdue_reported = 0;
  bit   [ 7:0] tenant_enable_prev = '0;  // TENANT_INT_ENABLE of the reference a cycle ago

  always @(negedge clk) begin
    if (!rst_n) begin
      check(!pready, "PREADY high in reset");
      check(!irq, "irq high in reset");
      ref_model.reset();
      tb_count         = 0;
      tb_bucket        = 0;
      tb_seen          = 0;
      tb_len           = 64;
      tb_windows       = 16;
      mon_open         = 0;
      stub_busy        = 0;
      request_cycle    = -1;
      cfg_due          = 1;
      reset_prev       = 1;
      overdue_reported = 0;
    end else begin
      cfg_t cfg_held;
      bit   exp_bucket_end;
      bit   exp_window_end;
      bit   exp_period_end;

      // Per-cycle invariants
      check(irq == |(ref_model.int_status & ref_model.int_enable), $sformatf(
            "irq %0b, INT_STATUS 0x%0h, INT_ENABLE 0x%0h",
            irq,
            ref_model.int_status,
            ref_model.int_enable
            ));
      if (cfg_due) begin
        check_cfg(cfg_if.cfg);
        cfg_due = 0;
      end
      // TENANT_INT_ENABLE is not shadowed and follows each write a cycle after it completes
      cfg_held = cfg_if.cfg;
      cfg_held.tenant_int_enable = cfg_prev.tenant_int_enable;
      if (!reset_prev && !commit_prev) begin
        check(cfg_held == cfg_prev, "active set changed without a commit");
      end
      cmp("tenant_int_enable", cfg_if.cfg.tenant_int_enable, tenant_enable_prev & tenant_bits());
      if (cfg_if.cfg.est_period != 0) begin
        check(longint'(cfg_if.cfg.est_recip) == TWO_POW_32 / cfg_if.cfg.est_period, $sformatf(
              "EST_RECIP %0d with EST_PERIOD %0d", cfg_if.cfg.est_recip, cfg_if.cfg.est_period));
      end else begin
        fail("active EST_PERIOD is 0");
      end

      // Timebase
      exp_bucket_end = (tb_count == tb_len - 1);
      exp_window_end = exp_bucket_end && (tb_bucket == 15);
      exp_period_end = exp_window_end && (tb_seen + 1 >= tb_windows);
      check(
          cfg_if.bucket_end == exp_bucket_end && cfg_if.window_end == exp_window_end &&
            cfg_if.period_end == exp_period_end && cfg_if.bucket == 4'(tb_bucket),
          $sformatf(
          "timebase end %0b%0b%0b bucket %0d, expected %0b%0b%0b bucket %0d (count %0d of %0d)",
          cfg_if.bucket_end,
          cfg_if.window_end,
          cfg_if.period_end,
          cfg_if.bucket,
          exp_bucket_end,
          exp_window_end,
          exp_period_end,
          tb_bucket,
          tb_count,
          tb_len
          ));

      // APB
      if (psel && !penable) begin
        check(!pready, "PREADY in a setup phase");
        mon_open     = 1;
        mon_addr     = paddr;
        mon_write    = pwrite;
        mon_wdata    = pwdata;
        mon_strb     = pstrb;
        mon_prot     = pprot;
        mon_forward  = ref_model.forwards(int'(paddr), pwrite, pprot);
        mon_error    = ref_model.local_error(int'(paddr), pwrite, pprot);
        mon_data     = (mon_error || pwrite) ? '0 : ref_model.read(int'(paddr), status_inputs());
        mon_waits    = 0;
        mon_requests = stub_requests;
      end else if (psel && penable && mon_open) begin
        if (pready) begin
          if (mon_forward) begin
            check(mon_waits >= 1, "statistics access without a wait state");
            check(stub_requests == mon_requests + 1, $sformatf(
                  "%0d statistics requests for one access", stub_requests - mon_requests));
            check(
                stub_addr == mon_addr && stub_write == mon_write &&
                  (!mon_write || stub_wdata == mon_wdata),
                "statistics request fields");
            check(pslverr == stub_error(mon_addr, mon_write), $sformatf(
                  "PSLVERR %0b for statistics address 0x%03h", pslverr, mon_addr));
            if (!mon_write) begin
              check(prdata == (stub_error(mon_addr, 0) ? 32'h0 : stub_data(mon_addr)), $sformatf(
                    "PRDATA 0x%08h from statistics address 0x%03h", prdata, mon_addr));
            end
          end else begin
            check(mon_waits == 0, $sformatf("%0d wait states at 0x%03h", mon_waits, mon_addr));
            check(stub_requests == mon_requests, "local access reached the statistics bus");
            check(pslverr == mon_error, $sformatf(
                  "PSLVERR %0b at 0x%03h %s prot %0d, expected %0b",
                  pslverr,
                  mon_addr,
                  mon_write ? "write" : "read",
                  mon_prot,
                  mon_error
                  ));
            if (!mon_write) begin
              check(prdata == mon_data, $sformatf(
                    "read 0x%03h returned 0x%08h, expected 0x%08h", mon_addr, prdata, mon_data));
            end
            if (mon_write && !mon_error) begin
              if (ref_model.write(int'(mon_addr), mon_wdata, mon_strb)) request_cycle = cycle;
            end
          end
          mon_open = 0;
        end else begin
          mon_waits++;
          if (!mon_forward) fail($sformatf("wait state on local address 0x%03h", mon_addr));
        end
      end else begin
        check(!pready, "PREADY outside an access phase");
      end

      // Commit
      if (cfg_if.commit) begin
        check(ref_model.pending, "commit with nothing pending");
        check(exp_bucket_end && cfg_if.bucket_end, "commit outside a bucket end");
        if (ref_model.pending) begin
          int latency;
          latency = cycle - request_cycle;
          check(latency <= SANITIZE_MAX + tb_len, $sformatf(
                "commit %0d cycles after the request, bucket length %0d", latency, tb_len));
          if (latency > commit_latency_max) commit_latency_max = latency;
          if (latency < commit_latency_min) commit_latency_min = latency;
          ref_model.commit();
        end
        commits++;
        commit_cycle = cycle;
        cfg_due      = 1;
      end else if (ref_model.pending && !overdue_reported &&
                   cycle - request_cycle > SANITIZE_MAX + tb_len) begin
        fail("commit overdue");
        overdue_reported = 1;
      end
      ref_model.int_status |= stats_bus.irq_cause & 14'h3FFC;

      // Advance the timebase model; a committed length applies from the next bucket
      if (exp_bucket_end) begin
        bucket_ends++;
        tb_count  = 0;
        tb_bucket = (tb_bucket + 1) % 16;
        if (exp_window_end) begin
          window_ends++;
          if (exp_period_end) period_ends++;
          tb_seen = exp_period_end ? 0 : tb_seen + 1;
        end
      end else begin
        tb_count++;
      end
      if (cfg_if.commit) begin
        tb_len     = int'(ref_model.active_field("WINDOW", "BUCKET_LEN"));
        tb_windows = ref_model.windows;
      end
      reset_prev = 0;
    end
    cfg_prev           = cfg_if.cfg;
    commit_prev        = cfg_if.commit;
    tenant_enable_prev = ref_model.tenant_int_enable;
  end

  // SANITIZING TIME
  // From the snapshot cycle to the first cycle with the result ready, against the 64 cycles that
  // the specification allows
  int sanitize_begin = -1;
  int sanitize_max = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      sanitize_begin = -1;
    end else begin
      if (dut.u_sanitize.start) sanitize_begin = cycle;
      if (dut.u_sanitize.done && sanitize_begin >= 0) begin
        if (cycle - sanitize_begin > sanitize_max) sanitize_max = cycle - sanitize_begin;
        check(cycle - sanitize_begin <= SANITIZE_MAX, $sformatf(
              "sanitizing took %0d cycles", cycle - sanitize_begin));
        sanitize_begin = -1;
      end
    end
  end

  // APB DRIVER
  // Inputs change just after the rising edge and hold for the whole cycle.
  task automatic next_cycle();
    @(posedge clk);
    #0.2;
  endtask

  task automatic bus_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom());
    pwdata  = $urandom();
    pstrb   = 4'($urandom());
    pprot   = 3'($urandom());
  endtask

  // Starts in the current cycle with the setup phase; returns in the cycle after completion
  task automatic apb_now(input bit write, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                         output bit err, output int done_cycle);
    bit done = 0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'($urandom());
    pstrb   = write ? strb : 4'h0;
    pprot   = prot;
    next_cycle();
    penable = 1'b1;
    for (int i = 0; i < 100 && !done; i++) begin
      @(negedge clk);
      if (!rst_n) break;
      if (pready) begin
        rdata      = prdata;
        err        = pslverr;
        done_cycle = cycle;
        done       = 1;
      end
    end
    if (!done && rst_n) fail($sformatf("APB access to 0x%03h never completed", addr));
    next_cycle();
    bus_idle();
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b001);
    logic [31:0] rdata;
    bit err;
    int done_cycle;
    next_cycle();
    apb_now(1'b1, addr, data, strb, prot, rdata, err, done_cycle);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata, output bit err,
                          input logic [2:0] prot = 3'b000);
    int done_cycle;
    next_cycle();
    apb_now(1'b0, addr, 32'h0, 4'h0, prot, rdata, err, done_cycle);
  endtask

  function automatic logic [31:0] read_value(logic [11:0] addr);
    return ref_model.read(int'(addr), status_inputs());
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) next_cycle();
  endtask

  task automatic apply_reset(int cycles = 4);
    next_cycle();
    rst_n = 1'b0;
    bus_idle();
    wait_cycles(cycles);
    rst_n = 1'b1;
  endtask

  // COMMIT HELPERS
  task automatic request_commit();
    apb_write(REG_CTRL, 32'h1, 4'h1);
  endtask

  task automatic wait_commit();
    int start = cycle;
    while (ref_model.pending && cycle - start < 2000) next_cycle();
    check(!ref_model.pending, "commit never completed");
    next_cycle();
  endtask

  task automatic commit_now();
    request_commit();
    check(ref_model.pending, "commit request not accepted");
    wait_commit();
  endtask

  // Reads every shadow and active register and EST_RECIP; the monitor compares them
  task automatic read_back_all();
    logic [31:0] data;
    bit err;
    foreach (ref_model.regs[i]) begin
      int offset = ref_model.regs[i].offset;
      if (ref_model.is_shadow(offset)) begin
        apb_read(12'(offset), data, err);
        apb_read(12'(offset + ACTIVE_OFFSET), data, err, 3'($urandom()));
      end
    end
    apb_read(12'(RECIP_OFFSET), data, err);
  endtask

  task automatic write_shadow_resets();
    foreach (ref_model.regs[i]) begin
      if (ref_model.is_shadow(ref_model.regs[i].offset)) begin
        apb_write(12'(ref_model.regs[i].offset), ref_model.regs[i].reset_word());
      end
    end
  endtask

  task automatic write_field(string reg_name, string field_name, longint unsigned value);
    reg_def r;
    field_def f;
    logic [31:0] word;
    r    = ref_model.by_name[reg_name];
    f    = r.find(field_name);
    word = (ref_model.shadow[r.offset] & ~f.mask()) | ((32'(value) << f.lsb) & f.mask());
    apb_write(12'(r.offset), word);
  endtask

  // RANDOM FIELD VALUES
  // Biased toward zero, the limits and the values around them, so most commits clamp something.
  function automatic longint unsigned pick(int width);
    longint unsigned top = (64'd1 << width) - 1;
    case ($urandom_range(
        9, 0
    ))
      0: return 0;
      1: return 1;
      2: return $urandom_range(16, 2) & top;
      3: return top;
      4: return $urandom_range(600, 2) & top;
      5: return $urandom_range(8200, 0) & top;
      default: return longint'($urandom()) & top;
    endcase
  endfunction

  function automatic longint unsigned pick_field(string reg_name, field_def f);
    int width = f.msb - f.lsb + 1;
    if (reg_name == "WINDOW") begin
      case ($urandom_range(
          9, 0
      ))
        0: return $urandom_range(3, 0);
        1: return $urandom_range(511, 257);
        2, 3: return $urandom_range(256, 33);
        default: return $urandom_range(32, 4);
      endcase
    end
    if (reg_name == "EST_PERIOD") begin
      case ($urandom_range(
          7, 0
      ))
        0: return 0;
        1: return 'hFFFFF - $urandom_range(5000, 0);
        2: return $urandom_range(4096, 1);
        3: return 64 * $urandom_range(16383, 1);
        default: return $urandom_range('hFFFFF, 0);
      endcase
    end
    if (reg_name == "TIMING") begin
      case ($urandom_range(
          3, 0
      ))
        0: return $urandom_range(12, 0);
        1: return $urandom_range(255, 200);
        default: return $urandom_range(255, 0);
      endcase
    end
    return pick(width);
  endfunction

  task automatic write_random_shadow();
    foreach (ref_model.regs[i]) begin
      reg_def r = ref_model.regs[i];
      logic [31:0] word;
      if (!ref_model.is_shadow(r.offset)) continue;
      word = 32'($urandom()) & ~r.mask();  // undefined bits must be ignored
      foreach (r.fields[j])
      word |= (32'(pick_field(r.name, r.fields[j])) << r.fields[j].lsb) & r.fields[j].mask();
      apb_write(12'(r.offset), word);
    end
  endtask

  // TESTS
  string regs_file = "";

  // Reset values of every register, taken from the dump of sw/tq_regs.h
  task automatic test_header_resets();
    int fd;
    int fields_seen = 0;
    int actives_seen = 0;
    bit [31:0] word[int];
    bit [31:0] mask[int];
    int active_of[int];
    logic [31:0] data;
    bit err;
    test_name = "header reset values";
    fd = (regs_file != "") ? $fopen(regs_file, "r") : 0;
    check(fd != 0, $sformatf("cannot open the register dump '%s'", regs_file));
    if (fd == 0) return;
    forever begin
      string kind, reg_name, field_name;
      int offset, shift, active_offset;
      bit [31:0] field_mask, field_reset;
      int n;
      n = $fscanf(fd, "%s", kind);
      if (n != 1 || kind == "E") break;
      if (kind == "F") begin
        n = $fscanf(fd, "%s %s %h %d %h %h", reg_name, field_name, offset, shift, field_mask,
                    field_reset);
        check(n == 6, "malformed field line in the register dump");
        fields_seen++;
        if (!ref_model.by_name.exists(reg_name)) begin
          fail($sformatf("header register %s is not in the reference", reg_name));
          continue;
        end
        begin
          reg_def   r = ref_model.by_name[reg_name];
          field_def f = r.find(field_name);
          check(
              r.offset == offset && f.lsb == shift && f.mask() == field_mask && f.reset == field_reset,
              $sformatf(
              "header %s.%s offset 0x%03h shift %0d mask 0x%08h reset 0x%0h differs",
              reg_name,
              field_name,
              offset,
              shift,
              field_mask,
              field_reset
              ));
        end
        check((field_mask >> shift) >= field_reset, $sformatf(
              "header reset of %s.%s does not fit", reg_name, field_name));
        if (!word.exists(offset)) begin
          word[offset] = 0;
          mask[offset] = 0;
        end
        word[offset] |= field_reset << shift;
        mask[offset] |= field_mask;
      end else if (kind == "A") begin
        n = $fscanf(fd, "%s %h %h", reg_name, offset, active_offset);
        check(n == 3 && active_offset == offset + ACTIVE_OFFSET, $sformatf(
              "header active offset of %s is 0x%03h", reg_name, active_offset));
        active_of[offset] = active_offset;
        actives_seen++;
      end else begin
        fail($sformatf("unknown line '%s' in the register dump", kind));
        break;
      end
    end
    $fclose(fd);

    begin
      int fields_expected = 0;
      int shadows_expected = 0;
      foreach (ref_model.regs[i]) begin
        fields_expected += ref_model.regs[i].fields.size();
        if (ref_model.is_shadow(ref_model.regs[i].offset)) shadows_expected++;
      end
      check(fields_seen == fields_expected, $sformatf(
            "header has %0d fields, the map %0d", fields_seen, fields_expected));
      check(actives_seen == shadows_expected, $sformatf(
            "header has %0d active offsets, the map %0d", actives_seen, shadows_expected));
    end

    // Every register that tq_csr serves, read through APB against the header. A rank slot without
    // a rank in this build reads 0.
    foreach (word[offset]) begin
      bit [31:0] expected;
      if (offset >= STATS_FIRST) continue;
      expected = absent_reg(offset) ? 32'h0 : word[offset];
      apb_read(12'(offset), data, err);
      check(!err && data == expected, $sformatf(
            "reset of 0x%03h reads 0x%08h err %0b, expected 0x%08h", offset, data, err, expected));
      if (active_of.exists(offset)) begin
        apb_read(12'(active_of[offset]), data, err);
        check(!err && data == expected, $sformatf(
              "reset of active 0x%03h reads 0x%08h, expected 0x%08h",
              active_of[offset],
              data,
              expected
              ));
      end
    end

    // Defined bits of the writable registers, from the header masks. A TENANT_MAP field keeps the
    // bits of the build's tenant count and TENANT_INT_ENABLE a bit per tenant of the build.
    foreach (word[offset]) begin
      bit [31:0] expected;
      if (!ref_model.is_shadow(
              offset
          ) && offset != REG_INT_ENABLE && offset != REG_TENANT_INT_ENABLE)
        continue;
      expected = absent_reg(offset) ? 32'h0 : mask[offset];
      if (is_map_reg(offset)) expected &= map_mask();
      if (offset == REG_TENANT_INT_ENABLE) expected &= tenant_bits();
      apb_write(12'(offset), 32'hFFFF_FFFF);
      apb_read(12'(offset), data, err);
      check(!err && data == expected, $sformatf(
            "0x%03h reads 0x%08h after all ones, expected 0x%08h", offset, data, expected));
      apb_write(12'(offset), word[offset]);
    end
    apb_write(REG_INT_ENABLE, 32'h0);
    apb_write(REG_TENANT_INT_ENABLE, 32'h0);
  endtask

  task automatic test_first_access_after_reset();
    logic [31:0] data;
    bit err;
    int done_cycle;
    test_name = "access in the first cycle after reset";
    next_cycle();
    rst_n = 1'b0;
    bus_idle();
    wait_cycles(3);
    // Setup phase in the first cycle with rst_n high
    rst_n = 1'b1;
    apb_now(1'b0, REG_ID, 32'h0, 4'h0, 3'b000, data, err, done_cycle);
    check(data == ID_VALUE && !err, $sformatf("ID read right after reset gave 0x%08h", data));
    next_cycle();
    rst_n = 1'b0;
    wait_cycles(2);
    rst_n = 1'b1;
    apb_now(1'b1, REG_PD_IDLE, 32'h1234, 4'hF, 3'b001, data, err, done_cycle);
    apb_read(REG_PD_IDLE, data, err);
    check(data == 32'h1234, "write right after reset was lost");
    apply_reset();
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    bit err;
    test_name = "RW with byte strobes";
    for (int n = 0; n < 400; n++) begin
      int offset;
      do
      offset = 'h100 + 4 * $urandom_range(SHADOW_WORDS - 1, 0);
      while (!ref_model.is_shadow(
          offset
      ));
      if (n % 8 == 0) offset = REG_INT_ENABLE;
      if (n % 8 == 4) offset = REG_TENANT_INT_ENABLE;
      apb_write(12'(offset), $urandom(), 4'($urandom()));
      apb_read(12'(offset), data, err);
    end

    test_name = "RO";
    foreach (ref_model.regs[i]) begin
      int offset = ref_model.regs[i].offset;
      if (ref_model.is_shadow(offset)) apb_write(12'(offset + ACTIVE_OFFSET), $urandom());
    end
    apb_write(REG_ID, $urandom());
    apb_write(REG_STATUS, 32'hFFFF_FFFF);
    apb_write(12'(RECIP_OFFSET), $urandom());
    read_back_all();

    test_name = "W1S";
    apb_write(REG_CTRL, 32'h1, 4'b1110);
    apb_write(REG_CTRL, 32'hFFFF_FFFE, 4'hF);
    apb_read(REG_CTRL, data, err);
    check(data == 0 && !ref_model.pending, "CTRL.COMMIT set without a strobed 1");
    apb_write(REG_CTRL, 32'h1, 4'h1);
    apb_read(REG_CTRL, data, err);
    check(data == 1, "CTRL.COMMIT does not read 1 while pending");
    apb_read(REG_STATUS, data, err);
    check(data[0] == 1, "STATUS.COMMIT_PENDING not set while pending");
    wait_commit();
    apb_read(REG_CTRL, data, err);
    check(data == 0, "CTRL.COMMIT still set after the commit");

    test_name = "W1C and WC";
    for (int round = 0; round < 6; round++) begin
      // Zero every field that has a rule, so flags of both words get set
      foreach (ref_model.regs[i]) begin
        if (ref_model.is_shadow(ref_model.regs[i].offset))
          apb_write(12'(ref_model.regs[i].offset), 32'h0);
      end
      commit_now();
      check(ref_model.flags[49:32] != 0 && ref_model.flags[31:0] != 0 &&
                ref_model.flags[NUM_FLAGS-1:64] != 0, "zero set did not clamp");
      for (int n = 0; n < 12; n++) begin
        apb_write(REG_CLAMP_FLAGS0, $urandom(), 4'($urandom()));
        apb_read(REG_CLAMP_FLAGS0, data, err);
        apb_write(REG_CLAMP_FLAGS1, $urandom(), 4'($urandom()));
        apb_read(REG_CLAMP_FLAGS1, data, err);
        apb_write(REG_CLAMP_FLAGS2, $urandom(), 4'($urandom()));
        apb_read(REG_CLAMP_FLAGS2, data, err);
        apb_write(REG_INT_STATUS, $urandom(), 4'($urandom()));
        apb_read(REG_INT_STATUS, data, err);
      end
      if (round == 4) begin
        // CLAMP_COUNT is above 255 by now, so byte strobes matter
        check(ref_model.clamp_count > 255, $sformatf(
              "clamp count %0d too small for the byte test", ref_model.clamp_count));
        apb_write(REG_CLAMP_COUNT, $urandom(), 4'b0010);
        apb_read(REG_CLAMP_COUNT, data, err);
        apb_write(REG_CLAMP_COUNT, $urandom(), 4'b0000);
        apb_read(REG_CLAMP_COUNT, data, err);
        apb_write(REG_CLAMP_COUNT, 32'h0, 4'hF);
        apb_read(REG_CLAMP_COUNT, data, err);
        check(data == 0, "CLAMP_COUNT not cleared by a write");
      end
    end
    write_shadow_resets();
    commit_now();
  endtask

  task automatic test_pprot();
    logic [31:0] data;
    bit err;
    test_name = "PPROT";
    for (int n = 0; n < 150; n++) begin
      int offset;
      bit [2:0] prot = 3'($urandom()) & 3'b110;
      do
      offset = 'h100 + 4 * $urandom_range(SHADOW_WORDS - 1, 0);
      while (!ref_model.is_shadow(
          offset
      ));
      case (n % 6)
        0: offset = REG_INT_ENABLE;
        3: offset = REG_TENANT_INT_ENABLE;
        1: offset = REG_CTRL;
        2: offset = REG_CLAMP_COUNT;
        default: ;
      endcase
      apb_write(12'(offset), $urandom(), 4'hF, prot);
      apb_read(12'(offset), data, err, 3'($urandom()));
    end
    check(!ref_model.pending, "unprivileged CTRL write started a commit");
  endtask

  task automatic test_slverr();
    logic [31:0] data;
    bit err;
    int unmapped[$] = '{
        'h02C,
        'h030,
        'h0FC,
        'h248,
        'h3FC,
        'h400,
        'h424,
        'h4FC,
        'h648,
        'h7FC,
        'hD00,
        'hFFC
    };
    int misaligned[$] = '{'h001, 'h005, 'h101, 'h102, 'h103, 'h502, 'h5FD, 'h801, 'hC0E};
    test_name = "PSLVERR";
    foreach (unmapped[i]) begin
      apb_read(12'(unmapped[i]), data, err);
      check(err && data == 0, $sformatf(
            "unmapped read 0x%03h gave 0x%08h err %0b", unmapped[i], data, err));
      apb_write(12'(unmapped[i]), $urandom());
    end
    foreach (misaligned[i]) begin
      apb_read(12'(misaligned[i]), data, err);
      check(err, $sformatf("misaligned read 0x%03h without PSLVERR", misaligned[i]));
      apb_write(12'(misaligned[i]), $urandom());
    end
    for (int n = 0; n < 600; n++) begin
      logic [11:0] addr = 12'($urandom());
      if (ref_model.is_stats(int'(addr)) || addr == REG_CTRL) continue;
      if ($urandom_range(1, 0) == 1) apb_write(addr, $urandom(), 4'($urandom()), 3'($urandom()));
      else apb_read(addr, data, err, 3'($urandom()));
    end
    read_back_all();
  endtask

  task automatic test_stats_bus();
    logic [31:0] data;
    bit err;
    test_name = "statistics bus";
    for (int n = 0; n < 300; n++) begin
      logic [11:0] addr = 12'h800 + 12'(4 * $urandom_range('h13F, 0));
      if (n % 17 == 0) addr[1:0] = 2'($urandom_range(3, 1));
      stub_delay_max = (n < 100) ? 0 : (n < 200) ? 2 : 6;
      if ($urandom_range(1, 0) == 1) apb_write(addr, $urandom(), 4'($urandom()), 3'($urandom()));
      else apb_read(addr, data, err, 3'($urandom()));
    end
    stub_delay_max = 4;
  endtask

  // DIRECTED RULES
  typedef struct {
    string reg_name;
    string field_name;
    longint unsigned value;
  } field_value_t;

  typedef field_value_t field_list_t[$];

  // A case lists its fields as REG.FIELD=value items separated by spaces, with a decimal value or
  // one in 'h hex
  function automatic field_list_t parse_fields(string list);
    field_list_t fields;
    int first = 0;
    for (int i = 0; i <= list.len(); i++) begin
      string item;
      string digits;
      int dot = -1;
      int equals = -1;
      int found;
      field_value_t field;
      if (i < list.len() && list[i] != " ") continue;
      if (i == first) begin
        first = i + 1;
        continue;
      end
      item  = list.substr(first, i - 1);
      first = i + 1;
      for (int j = 0; j < item.len(); j++) begin
        if (item[j] == "." && dot < 0) dot = j;
        if (item[j] == "=" && equals < 0) equals = j;
      end
      if (dot < 1 || equals < dot + 2 || equals == item.len() - 1) begin
        fail($sformatf("directed case item '%s' is not REG.FIELD=value", item));
        continue;
      end
      field.reg_name   = item.substr(0, dot - 1);
      field.field_name = item.substr(dot + 1, equals - 1);
      digits           = item.substr(equals + 1, item.len() - 1);
      if (digits.len() > 2 && digits.substr(0, 1) == "'h") begin
        found = $sscanf(digits.substr(2, digits.len() - 1), "%h", field.value);
      end else begin
        found = $sscanf(digits, "%d", field.value);
      end
      if (found != 1) begin
        fail($sformatf("directed case item '%s' has no value", item));
      end else if (!ref_model.by_name.exists(field.reg_name)) begin
        fail($sformatf("directed case names register %s, which the map lacks", field.reg_name));
      end else begin
        fields.push_back(field);
      end
    end
    return fields;
  endfunction

  // A case that writes or expects the register or flag of a rank slot without a rank, or of a
  // tenant the build does not have, is written for the full build, and a smaller build leaves it
  // out and says so.
  int directed_left_out = 0;

  function automatic bit names_absent(string reg_name);
    for (int i = 0; i < 2 * RANK_SLOTS; i++) begin
      if (reg_name == $sformatf("RANK_ACT_LIMIT%0d", i)) return !slot_present(i);
    end
    for (int t = 0; t < MAX_TENANTS; t++) begin
      if (reg_name == $sformatf("TENANT_ACT_LIMIT%0d", t)) return t >= TENANTS;
    end
    return 0;
  endfunction

  function automatic bit case_fits_build(int flag, field_list_t sets, field_list_t wants);
    int slot = flag - CLF_RANK_LIMIT0;
    int tenant = flag - CLF_TENANT_LIMIT0;
    if (slot >= 0 && slot < 2 * RANK_SLOTS && !slot_present(slot)) return 0;
    if (tenant >= 0 && tenant < MAX_TENANTS && tenant >= TENANTS) return 0;
    foreach (sets[i]) if (names_absent(sets[i].reg_name)) return 0;
    foreach (wants[i]) if (names_absent(wants[i].reg_name)) return 0;
    return 1;
  endfunction

  // Starts from the reset values, writes the fields listed in writes, commits, and checks the
  // fields listed in expects, which are worked out by hand from the rules, and that flag bit flag
  // was set (-1 for a commit that clamps nothing). A count of 0 or more is the worked CLAMP_COUNT
  // of the commit, and a clear flag of 0 or more must stay clear.
  task automatic directed(string label, int flag, string writes, string expects, int count = -1,
                          int clear_flag = -1);
    field_list_t sets;
    field_list_t wants;
    logic [31:0] data0, data1, data2;
    logic [NUM_FLAGS-1:0] flags_read;
    bit err;
    test_name = {"rule: ", label};
    sets = parse_fields(writes);
    wants = parse_fields(expects);
    if (!case_fits_build(flag, sets, wants)) begin
      $display("tb_csr: directed case '%s' left out, it needs the full build", label);
      directed_left_out++;
      return;
    end
    write_shadow_resets();
    foreach (sets[i]) write_field(sets[i].reg_name, sets[i].field_name, sets[i].value);
    apb_write(REG_CLAMP_FLAGS0, 32'hFFFF_FFFF);
    apb_write(REG_CLAMP_FLAGS1, 32'hFFFF_FFFF);
    apb_write(REG_CLAMP_FLAGS2, 32'hFFFF_FFFF);
    apb_write(REG_CLAMP_COUNT, 32'h0);
    commit_now();
    foreach (wants[i]) begin
      longint unsigned seen = ref_model.active_field(wants[i].reg_name, wants[i].field_name);
      check(seen == wants[i].value, $sformatf(
            "reference gives %s.%s = %0d, worked value %0d",
            wants[i].reg_name,
            wants[i].field_name,
            seen,
            wants[i].value
            ));
    end
    apb_read(REG_CLAMP_FLAGS0, data0, err);
    apb_read(REG_CLAMP_FLAGS1, data1, err);
    apb_read(REG_CLAMP_FLAGS2, data2, err);
    flags_read = {data2[NUM_FLAGS-65:0], data1, data0};
    if (flag >= 0) begin
      check(flags_read[flag] && ref_model.new_flags[flag], $sformatf("clamp flag %0d not set", flag
            ));
    end else begin
      check(flags_read == 0 && ref_model.new_count == 0, "unexpected clamp");
    end
    if (clear_flag >= 0) begin
      check(!flags_read[clear_flag], $sformatf("clamp flag %0d set", clear_flag));
    end
    if (count >= 0) begin
      apb_read(REG_CLAMP_COUNT, data0, err);
      check(data0 == 32'(count), $sformatf("CLAMP_COUNT %0d, worked count %0d", data0, count));
    end
    read_back_all();
  endtask

  task automatic test_directed_rules();
    directed("reset values are clean", -1, "", "");

    directed("BUCKET_LEN zero", 0, "WINDOW.BUCKET_LEN=0",
             "WINDOW.BUCKET_LEN=4 EST_PERIOD.PERIOD=16384 RANK_ACT_LIMIT0.LIMIT=64");
    directed("BUCKET_LEN below 4", 0, "WINDOW.BUCKET_LEN=3", "WINDOW.BUCKET_LEN=4");
    directed("BUCKET_LEN above 256", 0, "WINDOW.BUCKET_LEN=300", "WINDOW.BUCKET_LEN=256");

    directed("TRRD_S below 8", 2, "TIMING.TRRD_S=0", "TIMING.TRRD_S=8");
    directed("TRRD_L below TRRD_S", 3, "TIMING.TRRD_S=20", "TIMING.TRRD_L=20 TIMING.TFAW=32");
    directed("TFAW below TRRD_L", 4, "TIMING.TFAW=5", "TIMING.TFAW=13");
    directed("TIMING chain", 4, "TIMING.TRRD_S=30 TIMING.TRRD_L=0 TIMING.TFAW=0",
             "TIMING.TRRD_L=30 TIMING.TFAW=30");

    directed("EST_PERIOD zero", 1, "EST_PERIOD.PERIOD=0", "EST_PERIOD.PERIOD=1024");
    directed("EST_PERIOD rounds up", 1, "EST_PERIOD.PERIOD=1000", "EST_PERIOD.PERIOD=1024");
    directed("EST_PERIOD rounds up past a multiple", 1, "EST_PERIOD.PERIOD=16385",
             "EST_PERIOD.PERIOD=17408");
    directed("EST_PERIOD past the field", 1, "EST_PERIOD.PERIOD='hFFFFF",
             "EST_PERIOD.PERIOD='hFFC00");
    directed("EST_PERIOD past the field, W not a power of 2", 1,
             "WINDOW.BUCKET_LEN=100 EST_PERIOD.PERIOD='hFFFFF", "EST_PERIOD.PERIOD=1048000");
    directed("EST_PERIOD already a multiple", 7,
             "WINDOW.BUCKET_LEN=100 EST_PERIOD.PERIOD=3200 RANK_ACT_LIMIT2.LIMIT=0",
             "EST_PERIOD.PERIOD=3200");

    // Four activates per tFAW: C = min(1024, 4 * ceil(8192 / 255)) = 132
    directed("ceiling from tFAW", 5, "TIMING.TFAW=255", {
             "RANK_ACT_LIMIT0.LIMIT=132 SUBCH_ACT_LIMIT1.LIMIT=264 CHAN_ACT_LIMIT.LIMIT=528 ",
             "THERM_ACT_LIMIT0.LIMIT=132 THERM_ACT_LIMIT3.LIMIT=64"
             });
    directed("ceiling from tFAW, odd window", 12, "WINDOW.BUCKET_LEN=37 TIMING.TFAW=200", $sformatf(
             "RANK_ACT_LIMIT7.LIMIT=%0d EMER_ACT_LIMIT.LIMIT=16", 4 * 24));
    directed("ceiling from the window", 9,
             "TIMING.TFAW=8 TIMING.TRRD_L=8 RANK_ACT_LIMIT4.LIMIT=2000",
             "RANK_ACT_LIMIT4.LIMIT=1024");

    directed("CHAN_ACT_LIMIT zero", 15, "CHAN_ACT_LIMIT.LIMIT=0", {
             "CHAN_ACT_LIMIT.LIMIT=1 SUBCH_ACT_LIMIT0.LIMIT=1 RANK_ACT_LIMIT1.LIMIT=1 ",
             "MIN_SHARE.SHARE=1"
             });
    directed("CHAN_ACT_LIMIT above 4C", 15, "CHAN_ACT_LIMIT.LIMIT=5000",
             "CHAN_ACT_LIMIT.LIMIT=4096");
    directed("SUBCH_ACT_LIMIT zero", 13, "SUBCH_ACT_LIMIT0.LIMIT=0",
             "SUBCH_ACT_LIMIT0.LIMIT=1 RANK_ACT_LIMIT1.LIMIT=1 RANK_ACT_LIMIT5.LIMIT=1024");
    directed("SUBCH_ACT_LIMIT above 2C", 14, "SUBCH_ACT_LIMIT1.LIMIT=3000",
             "SUBCH_ACT_LIMIT1.LIMIT=2048");
    directed("SUBCH_ACT_LIMIT above the channel", 14, "CHAN_ACT_LIMIT.LIMIT=1500",
             "SUBCH_ACT_LIMIT1.LIMIT=1500");
    directed("RANK_ACT_LIMIT zero", 11, "RANK_ACT_LIMIT6.LIMIT=0",
             "RANK_ACT_LIMIT6.LIMIT=1 MIN_SHARE.SHARE=1");
    directed("RANK_ACT_LIMIT above C", 6, "RANK_ACT_LIMIT1.LIMIT=2000",
             "RANK_ACT_LIMIT1.LIMIT=1024");
    directed("RANK_ACT_LIMIT above its subchannel", 8, "SUBCH_ACT_LIMIT0.LIMIT=500",
             "RANK_ACT_LIMIT3.LIMIT=500 RANK_ACT_LIMIT4.LIMIT=1024");
    directed("MIN_SHARE zero", 16, "MIN_SHARE.SHARE=0", "MIN_SHARE.SHARE=1");
    directed("MIN_SHARE above the smallest rank", 16,
             "MIN_SHARE.SHARE=2000 RANK_ACT_LIMIT5.LIMIT=300", "MIN_SHARE.SHARE=300");

    directed("RD_CAP0 rate zero", 17, "RD_CAP0.RATE=0", "RD_CAP0.RATE=1");
    directed("RD_CAP1 rate above 512", 18, "RD_CAP1.RATE=600", "RD_CAP1.RATE=512");
    directed("WR_CAP0 rate zero", 19, "WR_CAP0.RATE=0", "WR_CAP0.RATE=1");
    directed("WR_CAP1 rate above 512", 20, "WR_CAP1.RATE=1023", "WR_CAP1.RATE=512");
    directed("RD_CAP depth", 21, "RD_CAP1.DEPTH=1", "RD_CAP1.DEPTH=2");
    directed("WR_CAP depth", 21, "WR_CAP0.DEPTH=0", "WR_CAP0.DEPTH=2");
    directed("RAMP act step", 22, "RAMP.ACT_STEP=0", "RAMP.ACT_STEP=1");
    directed("RAMP rate step", 22, "RAMP.RATE_STEP=0", "RAMP.RATE_STEP=1");
    directed("EMER_ACT_LIMIT zero", 23, "EMER_ACT_LIMIT.LIMIT=0", "EMER_ACT_LIMIT.LIMIT=1");
    directed("EMER_ACT_LIMIT above C", 23, "EMER_ACT_LIMIT.LIMIT=5000",
             "EMER_ACT_LIMIT.LIMIT=1024");
    directed("EMER_COL_RATE read", 24, "EMER_COL_RATE.RD_RATE=0", "EMER_COL_RATE.RD_RATE=1");
    directed("EMER_COL_RATE write", 24, "EMER_COL_RATE.WR_RATE=700", "EMER_COL_RATE.WR_RATE=512");
    directed("STARVE_BOUND", 25, "STARVE_BOUND.BOUND=15", "STARVE_BOUND.BOUND=16");

    // Consistency rules, worked from the reset values (channel 4096, subchannels 2048, rates 512)
    if (RANKS == 4) begin
      directed("MIN_SHARE above a quarter of a subchannel", 45,
               "SUBCH_ACT_LIMIT1.LIMIT=100 MIN_SHARE.SHARE=50",
               "RANK_ACT_LIMIT5.LIMIT=100 MIN_SHARE.SHARE=25");
      directed("MIN_SHARE above an eighth of the channel", 46,
               "CHAN_ACT_LIMIT.LIMIT=100 MIN_SHARE.SHARE=20",
               "SUBCH_ACT_LIMIT0.LIMIT=100 MIN_SHARE.SHARE=12");
      directed("MIN_SHARE at an eighth of the channel", 13,
               "CHAN_ACT_LIMIT.LIMIT=100 MIN_SHARE.SHARE=12", "MIN_SHARE.SHARE=12");
      directed("STARVE_BOUND below the read cap", 47, "RD_CAP1.RATE=3 STARVE_BOUND.BOUND=100",
               "STARVE_BOUND.BOUND=342");
      directed("STARVE_BOUND below 16 and the write cap", 47,
               "WR_CAP0.RATE=50 STARVE_BOUND.BOUND=5", "STARVE_BOUND.BOUND=21");
      directed("STARVE_BOUND with a read rate of zero", 47,
               "RD_CAP0.RATE=0 STARVE_BOUND.BOUND=1000", "STARVE_BOUND.BOUND=1024");
    end else if (RANKS == 2) begin
      // Two ranks per subchannel: halves of a subchannel, quarters of the channel, 512 tokens
      directed("MIN_SHARE above half of a subchannel", 45,
               "SUBCH_ACT_LIMIT1.LIMIT=100 MIN_SHARE.SHARE=80",
               "RANK_ACT_LIMIT5.LIMIT=100 MIN_SHARE.SHARE=50");
      directed("MIN_SHARE above a quarter of the channel", 46,
               "CHAN_ACT_LIMIT.LIMIT=100 MIN_SHARE.SHARE=40",
               "SUBCH_ACT_LIMIT0.LIMIT=100 MIN_SHARE.SHARE=25");
      directed("MIN_SHARE at a quarter of the channel", 13,
               "CHAN_ACT_LIMIT.LIMIT=100 MIN_SHARE.SHARE=25", "MIN_SHARE.SHARE=25");
      directed("STARVE_BOUND below the read cap", 47, "RD_CAP1.RATE=3 STARVE_BOUND.BOUND=100",
               "STARVE_BOUND.BOUND=171");
      directed("STARVE_BOUND below 16 and the write cap", 47,
               "WR_CAP0.RATE=30 STARVE_BOUND.BOUND=5", "STARVE_BOUND.BOUND=18");
      directed("STARVE_BOUND with a read rate of zero", 17,
               "RD_CAP0.RATE=0 STARVE_BOUND.BOUND=1000", "STARVE_BOUND.BOUND=1000");
    end else begin
      fail($sformatf("no consistency cases written for %0d ranks per subchannel", RANKS));
    end
    directed("MIN_SHARE with a subchannel limit below 4", 45, "SUBCH_ACT_LIMIT0.LIMIT=3",
             "RANK_ACT_LIMIT0.LIMIT=3 MIN_SHARE.SHARE=1");
    directed("STARVE_BOUND at the write cap", 25, "WR_CAP0.RATE=64 STARVE_BOUND.BOUND=5",
             "STARVE_BOUND.BOUND=16");
    directed("TREFI", 26, "REF_CFG0.TREFI=10", "REF_CFG0.TREFI=64");
    directed("POSTPONE zero", 27, "REF_CFG0.POSTPONE=0", "REF_CFG0.POSTPONE=1");
    directed("POSTPONE above 8", 27, "REF_CFG0.POSTPONE=9", "REF_CFG0.POSTPONE=8");
    directed("PULLIN", 28, "REF_CFG0.PULLIN=15", "REF_CFG0.PULLIN=8");
    directed("PULLIN_TIMEOUT", 29, "REF_CFG1.PULLIN_TIMEOUT=0", "REF_CFG1.PULLIN_TIMEOUT=1");
    directed("RAAIMT", 30, "RAA_CFG0.RAAIMT=0", "RAA_CFG0.RAAIMT=1");
    directed("RAAMMT below RAAIMT", 31, "RAA_CFG0.RAAMMT=10",
             "RAA_CFG0.RAAMMT=32 RAA_CFG1.REF_DEC=32");
    directed("REF_DEC above RAAMMT", 32, "RAA_CFG1.REF_DEC=100", "RAA_CFG1.REF_DEC=96");
    directed("RAA chain", 32, "RAA_CFG0.RAAIMT=200 RAA_CFG0.RAAMMT=0 RAA_CFG1.REF_DEC=511",
             "RAA_CFG0.RAAMMT=200 RAA_CFG1.REF_DEC=200");
    directed("THERM_UP not above the previous", 33, "THERM_UP2.TEMP='h0500",
             "THERM_UP2.TEMP='h0551 THERM_UP3.TEMP='h05F0");
    directed("THERM_UP negative", 33, "THERM_UP1.TEMP='hFF00", "THERM_UP1.TEMP='h0501");
    directed("THERM_UP signed order kept", -1, "THERM_UP0.TEMP='hFF00 THERM_UP1.TEMP='hFFF0",
             "THERM_UP1.TEMP='hFFF0 THERM_UP2.TEMP='h05A0");
    directed("THERM_UP chain", 33, "THERM_UP1.TEMP='h0400 THERM_UP2.TEMP='h0400 THERM_UP3.TEMP=0",
             "THERM_UP1.TEMP='h0501 THERM_UP2.TEMP='h0502 THERM_UP3.TEMP='h0503");
    directed("THERM_ACT_LIMIT", 34, "THERM_ACT_LIMIT2.LIMIT=0", "THERM_ACT_LIMIT2.LIMIT=1");
    directed("THERM_COL_RATE", 35, "THERM_COL_RATE1.WR_RATE=0", "THERM_COL_RATE1.WR_RATE=1");
    directed("THERM_COL_RATE above 512", 35, "THERM_COL_RATE3.RD_RATE=1000",
             "THERM_COL_RATE3.RD_RATE=512");
    directed("SAFE_STEP", 36, "THERM_CFG.SAFE_STEP=7", "THERM_CFG.SAFE_STEP=4");
    directed("PWR_LIMIT", 37, "PWR_LIMIT.LIMIT=0", "PWR_LIMIT.LIMIT=1");
    directed("SETPOINT_STEP", 38, "PI_CFG.SETPOINT_STEP=0", "PI_CFG.SETPOINT_STEP=1");
    directed("BUDGET_MAX zero", 39, "PI_LIMITS.BUDGET_MAX=0",
             "PI_LIMITS.BUDGET_MAX=1 PI_LIMITS.BUDGET_MIN=1 PI_CFG.SAFE_BUDGET=1");
    directed("SAFE_BUDGET above BUDGET_MAX", 39, "PI_LIMITS.BUDGET_MAX=3000",
             "PI_CFG.SAFE_BUDGET=3000");
    directed("SAFE_BUDGET below BUDGET_MIN", 39, "PI_CFG.SAFE_BUDGET=100",
             "PI_CFG.SAFE_BUDGET=256");
    directed("BUDGET_MIN above BUDGET_MAX", 39,
             "PI_LIMITS.BUDGET_MIN='hF000 PI_LIMITS.BUDGET_MAX='h2000",
             "PI_LIMITS.BUDGET_MIN='h2000 PI_CFG.SAFE_BUDGET='h2000");
    directed("budget limits equal", -1,
             "PI_LIMITS.BUDGET_MIN=5000 PI_LIMITS.BUDGET_MAX=5000 PI_CFG.SAFE_BUDGET=5000",
             "PI_CFG.SAFE_BUDGET=5000");

    // Credit depth against one cycle of the heaviest passes: 4 x 2000 pJ with the reset weights
    directed("DEPTH below four activates", 48, "CREDIT_CFG.DEPTH=100", "CREDIT_CFG.DEPTH=8000");
    directed("DEPTH one below four activates", 48, "CREDIT_CFG.DEPTH=7999",
             "CREDIT_CFG.DEPTH=8000");
    directed("DEPTH at four activates", -1, "CREDIT_CFG.DEPTH=8000", "CREDIT_CFG.DEPTH=8000");
    directed("DEPTH below four writes", 48, "EW_CMD1.WR=30000", "CREDIT_CFG.DEPTH=120000");
    directed("DEPTH zero below four reads", 48, "EW_CMD0.RD=5000 CREDIT_CFG.DEPTH=0",
             "CREDIT_CFG.DEPTH=20000");
    directed("DEPTH at its largest", -1, "EW_CMD0.ACT='hFFFF CREDIT_CFG.DEPTH='hFFFFF",
             "CREDIT_CFG.DEPTH='hFFFFF");
    directed("DEPTH below four of the largest weight", 48, "EW_CMD0.ACT='hFFFF",
             "CREDIT_CFG.DEPTH=262140");
    directed("DEPTH zero with weights of zero", -1,
             "EW_CMD0.ACT=0 EW_CMD0.RD=0 EW_CMD1.WR=0 CREDIT_CFG.DEPTH=0", "CREDIT_CFG.DEPTH=0");
    directed("BUDGET_STEP zero", 49, "CREDIT_CFG.BUDGET_STEP=0", "CREDIT_CFG.BUDGET_STEP=1");

    // Budget pooling
    directed("POOL_STEP zero", 50, "POOL_STEP.STEP=0", "POOL_STEP.STEP=1");
    directed("POOL_FLOOR above PWR_LIMIT", 51, "POOL_BOUNDS.FLOOR=20001",
             "POOL_BOUNDS.FLOOR=20000");
    directed("POOL_FLOOR at PWR_LIMIT", -1, "POOL_BOUNDS.FLOOR=20000", "POOL_BOUNDS.FLOOR=20000");
    directed("POOL_FLOOR at a PWR_LIMIT raised from zero", 37,
             "PWR_LIMIT.LIMIT=0 POOL_BOUNDS.FLOOR=1", "PWR_LIMIT.LIMIT=1 POOL_BOUNDS.FLOOR=1");
    directed("POOL_MAX_BORROW zero", 52, "POOL_BOUNDS.MAX_BORROW=0", "POOL_BOUNDS.MAX_BORROW=1");
    directed("POOL_ROUND below 8", 53, "POOL_ROUND.ROUND=7", "POOL_ROUND.ROUND=8");
    directed("POOL_LEASE below POOL_ROUND", 54, "POOL_LEASE.LEASE=127", "POOL_LEASE.LEASE=128");
    directed("POOL_LEASE below a POOL_ROUND raised to 8", 54,
             "POOL_ROUND.ROUND=0 POOL_LEASE.LEASE=5", "POOL_ROUND.ROUND=8 POOL_LEASE.LEASE=8");
    directed("POOL_LEASE and POOL_ROUND at their largest", -1,
             "POOL_ROUND.ROUND='hFFFF POOL_LEASE.LEASE='hFFFFF", "POOL_LEASE.LEASE='hFFFFF");
    directed("PT_RANGE", 40, "PT_RANGE.MIN=60001", "PT_RANGE.MIN=60000");
    directed("PT_SLEW", 40, "PT_SLEW.SLEW=0", "PT_SLEW.SLEW=1");
    directed("PT_TIMING stale", 41, "PT_TIMING.STALE=0", "PT_TIMING.STALE=1");
    directed("PT_TIMING stuck", 41, "PT_TIMING.STUCK=0", "PT_TIMING.STUCK=1");
    directed("PT_RUNS", 41, "PT_RUNS.BAD_RUN=0 PT_RUNS.GOOD_RUN=0",
             "PT_RUNS.BAD_RUN=1 PT_RUNS.GOOD_RUN=1");
    directed("TT_RANGE", 42, "TT_RANGE.MIN='h0800", "TT_RANGE.MIN='h07D0");
    directed("TT_RANGE negative minimum kept", -1, "TT_RANGE.MIN='hFFFF", "TT_RANGE.MIN='hFFFF");
    directed("TT_SLEW", 42, "TT_SLEW.SLEW=0", "TT_SLEW.SLEW=1");
    directed("TT_TIMING", 43, "TT_TIMING.STALE=0 TT_TIMING.STUCK=0",
             "TT_TIMING.STALE=1 TT_TIMING.STUCK=1");
    directed("TT_RUNS bad", 43, "TT_RUNS.BAD_RUN=0", "TT_RUNS.BAD_RUN=1");
    directed("TT_RUNS good", 43, "TT_RUNS.GOOD_RUN=0", "TT_RUNS.GOOD_RUN=1");
    directed("PD_IDLE", 44, "PD_IDLE.CYCLES=0", "PD_IDLE.CYCLES=1");

    // Tenant limits, worked from the reset values (C = 1024, CHAN_ACT_LIMIT 4096)
    directed("TENANT_ACT_LIMIT zero", 58, "TENANT_ACT_LIMIT3.LIMIT=0", "TENANT_ACT_LIMIT3.LIMIT=1",
             1);
    directed("TENANT_ACT_LIMIT above 4C", 55, "TENANT_ACT_LIMIT0.LIMIT=5000",
             "TENANT_ACT_LIMIT0.LIMIT=4096", 1);
    directed("TENANT_ACT_LIMIT at 4C and at 1", -1,
             "TENANT_ACT_LIMIT6.LIMIT=4096 TENANT_ACT_LIMIT7.LIMIT=1",
             "TENANT_ACT_LIMIT6.LIMIT=4096 TENANT_ACT_LIMIT7.LIMIT=1");
    directed("TENANT_ACT_LIMIT above 4C from tFAW", 56,
             "TIMING.TFAW=255 TENANT_ACT_LIMIT1.LIMIT=600 TENANT_ACT_LIMIT2.LIMIT=528",
             "TENANT_ACT_LIMIT1.LIMIT=528 TENANT_ACT_LIMIT2.LIMIT=528", -1, 57);
    // Tenants 4 and up keep their reset limit of 4096, which is above the channel limit too
    directed("TENANT_ACT_LIMIT above the channel under the static budget", 57, {
             "MODE.MODE=1 CHAN_ACT_LIMIT.LIMIT=2000 SUBCH_ACT_LIMIT0.LIMIT=2000 ",
             "SUBCH_ACT_LIMIT1.LIMIT=2000 TENANT_ACT_LIMIT0.LIMIT='hFFFF ",
             "TENANT_ACT_LIMIT1.LIMIT=0 TENANT_ACT_LIMIT2.LIMIT=3000 TENANT_ACT_LIMIT3.LIMIT=2000"
             }, {
             "TENANT_ACT_LIMIT0.LIMIT=2000 TENANT_ACT_LIMIT1.LIMIT=1 TENANT_ACT_LIMIT2.LIMIT=2000 ",
             "TENANT_ACT_LIMIT3.LIMIT=2000"
             }, 3 + TENANTS - 4, 58);
    directed("TENANT_ACT_LIMIT above the channel without the static budget", 55, {
             "MODE.MODE='h1E CHAN_ACT_LIMIT.LIMIT=2000 SUBCH_ACT_LIMIT0.LIMIT=2000 ",
             "SUBCH_ACT_LIMIT1.LIMIT=2000 TENANT_ACT_LIMIT0.LIMIT='hFFFF ",
             "TENANT_ACT_LIMIT1.LIMIT=0 TENANT_ACT_LIMIT2.LIMIT=3000"
             },
             "TENANT_ACT_LIMIT0.LIMIT=4096 TENANT_ACT_LIMIT1.LIMIT=1 TENANT_ACT_LIMIT2.LIMIT=3000",
             2, 57);
    directed("TENANT_ACT_LIMIT against a channel limit raised from zero", 58,
             "MODE.MODE='h11 CHAN_ACT_LIMIT.LIMIT=0 TENANT_ACT_LIMIT3.LIMIT=2",
             "CHAN_ACT_LIMIT.LIMIT=1 TENANT_ACT_LIMIT3.LIMIT=1 TENANT_ACT_LIMIT0.LIMIT=1");
    directed("TENANT_ACT_LIMIT above 4C and the channel under the static budget", 60,
             "MODE.MODE=1 TENANT_ACT_LIMIT5.LIMIT=4097", "TENANT_ACT_LIMIT5.LIMIT=4096", 1);
    directed("TENANT_MAP has no rule", -1,
             "TENANT_MAP0.CLASS='h7654_3210 TENANT_MAP1.CLASS='hFFFF_FFFF", $sformatf(
             "TENANT_MAP0.CLASS=%0d TENANT_MAP1.CLASS=%0d", 'h7654_3210 & map_mask(), map_mask()));

    // Steering fields, worked from the reset values (RAAIMT 32, RAAMMT 96, REF_DEC 32)
    directed("RH_HOT zero", CLF_RH_HOT, "RH_HOT.HOT=0", "RH_HOT.HOT=1", 1, CLF_RH_HOT_MMT);
    directed("RH_GAP zero", CLF_RH_GAP, "RH_GAP.GAP=0", "RH_GAP.GAP=1", 1);
    directed("RH_BURST zero", CLF_RH_BURST, "RH_BURST.BURST=0", "RH_BURST.BURST=1", 1);
    directed("RH_HOT, RH_GAP and RH_BURST zero", CLF_RH_GAP,
             "RH_HOT.HOT=0 RH_GAP.GAP=0 RH_BURST.BURST=0",
             "RH_HOT.HOT=1 RH_GAP.GAP=1 RH_BURST.BURST=1", 3, CLF_RH_HOT_MMT);
    directed("RH_HOT at RAAMMT", CLF_RH_HOT_MMT, "RH_HOT.HOT=96", "RH_HOT.HOT=95", 1, CLF_RH_HOT);
    directed("RH_HOT above RAAMMT", CLF_RH_HOT_MMT, "RH_HOT.HOT=511", "RH_HOT.HOT=95", 1,
             CLF_RH_HOT);
    directed("RH_HOT just below RAAMMT", -1, "RH_HOT.HOT=95", "RH_HOT.HOT=95");
    directed("RH_HOT against a lowered RAAMMT", CLF_RH_HOT_MMT, "RAA_CFG0.RAAMMT=40 RH_HOT.HOT=64",
             "RAA_CFG0.RAAMMT=40 RH_HOT.HOT=39", 1);
    directed("RH_HOT against RAAMMT raised to RAAIMT", CLF_RH_HOT_MMT,
             "RAA_CFG0.RAAIMT=50 RAA_CFG0.RAAMMT=20 RH_HOT.HOT=50",
             "RAA_CFG0.RAAMMT=50 RH_HOT.HOT=49", 2);
    directed("RH_HOT below a raised RAAMMT", -1, "RAA_CFG0.RAAMMT=300 RH_HOT.HOT=299",
             "RH_HOT.HOT=299");
    // RAAIMT, RAAMMT and REF_DEC become 1, and RH_HOT at RAAMMT stays at 1
    directed("RH_HOT against a RAAMMT of 1", CLF_RH_HOT_MMT,
             "RAA_CFG0.RAAIMT=0 RAA_CFG0.RAAMMT=0 RH_HOT.HOT=64",
             "RAA_CFG0.RAAMMT=1 RAA_CFG1.REF_DEC=1 RH_HOT.HOT=1", 4, CLF_RH_HOT);
    // A zero RH_HOT becomes 1, which the RAAMMT rule leaves alone, so it counts once
    directed("RH_HOT zero against a RAAMMT of 1", CLF_RH_HOT,
             "RAA_CFG0.RAAIMT=0 RAA_CFG0.RAAMMT=0 RH_HOT.HOT=0", "RH_HOT.HOT=1", 4, CLF_RH_HOT_MMT);
    directed("RH_HOT of 1 at a RAAMMT of 1", -1,
             "RAA_CFG0.RAAIMT=1 RAA_CFG0.RAAMMT=1 RAA_CFG1.REF_DEC=1 RH_HOT.HOT=1", "RH_HOT.HOT=1");
    directed("RH_GAP, RH_BURST and MODE at their largest", -1,
             "RH_GAP.GAP='hFFFF RH_BURST.BURST='hFF MODE.MODE='h3F",
             "RH_GAP.GAP='hFFFF RH_BURST.BURST='hFF MODE.MODE='h3F");
  endtask

  // Rank slots without a rank: writes are taken without PSLVERR and change nothing, and a commit
  // clamps none of them. Four ranks per subchannel leave no slot empty.
  task automatic test_absent_slots();
    logic [31:0] data;
    bit err;
    int absent = 0;
    test_name = "absent rank slots";
    write_shadow_resets();
    apb_write(REG_CLAMP_FLAGS0, 32'hFFFF_FFFF);
    for (int i = 0; i < 2 * RANK_SLOTS; i++) begin
      logic [11:0] offset = REG_RANK_ACT_LIMIT0 + 12'(4 * i);
      if (slot_present(i)) continue;
      absent++;
      apb_write(offset, (i % 2 == 0) ? 32'h0 : 32'hFFFF);
      apb_read(offset, data, err);
      check(!err && data == 0, $sformatf("absent slot %0d reads 0x%08h err %0b", i, data, err));
    end
    check(absent == 2 * (RANK_SLOTS - RANKS), $sformatf("%0d absent slots", absent));
    if (absent == 0) return;
    commit_now();
    apb_read(REG_CLAMP_FLAGS0, data, err);
    check(data == 0 && ref_model.new_count == 0, $sformatf(
          "commit with only absent slots written gave CLAMP_FLAGS0 0x%08h", data));
    for (int i = 0; i < 2 * RANK_SLOTS; i++) begin
      if (slot_present(i)) continue;
      apb_read(REG_RANK_ACT_LIMIT0 + 12'(4 * i) + 12'h400, data, err);
      check(!err && data == 0, $sformatf("active copy of absent slot %0d reads 0x%08h", i, data));
    end
  endtask

  // Tenants the build does not have: limits and enables read 0 and ignore writes, map fields keep
  // the low bits, and a commit that clamps every present tenant sets no flag of an absent one.
  task automatic test_absent_tenants();
    logic [31:0] data;
    bit err;
    test_name = "absent tenants";
    write_shadow_resets();
    apb_write(REG_CLAMP_FLAGS1, 32'hFFFF_FFFF);
    for (int t = TENANTS; t < MAX_TENANTS; t++) begin
      logic [11:0] offset = REG_TENANT_ACT_LIMIT0 + 12'(4 * t);
      apb_write(offset, (t % 2 == 0) ? 32'h0 : 32'hFFFF);
      apb_read(offset, data, err);
      check(!err && data == 0, $sformatf(
            "absent tenant %0d limit reads 0x%08h err %0b", t, data, err));
    end
    apb_write(REG_TENANT_INT_ENABLE, 32'hFFFF_FFFF);
    apb_read(REG_TENANT_INT_ENABLE, data, err);
    check(data == tenant_bits(), $sformatf("TENANT_INT_ENABLE reads 0x%08h after all ones", data));
    apb_write(REG_TENANT_INT_ENABLE, 32'h0);
    apb_write(REG_TENANT_MAP0 + 12'h4, 32'hFFFF_FFFF);
    apb_read(REG_TENANT_MAP0 + 12'h4, data, err);
    check(data == map_mask(), $sformatf("TENANT_MAP1 reads 0x%08h after all ones", data));
    write_field("MODE", "MODE", 1);
    write_field("CHAN_ACT_LIMIT", "LIMIT", 0);
    commit_now();
    apb_read(REG_CLAMP_FLAGS1, data, err);
    for (int t = 0; t < MAX_TENANTS; t++) begin
      check(data[CLF_TENANT_LIMIT0-32+t] == (t < TENANTS), $sformatf(
            "clamp flag of tenant %0d is %0b with %0d tenants",
            t,
            data[CLF_TENANT_LIMIT0-32+t],
            TENANTS
            ));
    end
    for (int t = TENANTS; t < MAX_TENANTS; t++) begin
      apb_read(REG_TENANT_ACT_LIMIT0 + 12'(4 * t) + 12'h400, data, err);
      check(!err && data == 0, $sformatf("active limit of absent tenant %0d reads 0x%08h", t, data
            ));
    end
    write_shadow_resets();
    commit_now();
  endtask

  // A new map and new limits reach cfg_if.cfg in the commit cycle together with the other fields,
  // and not a cycle before
  task automatic test_tenant_commit();
    cfg_t old_cfg;
    bit [31:0] map_words[2] = '{32'h1234_5670, 32'h0765_4321};
    bit seen = 0;
    test_name = "tenant map and limits commit with the rest";
    write_shadow_resets();
    commit_now();
    old_cfg = cfg_if.cfg;
    apb_write(REG_TENANT_MAP0, map_words[0]);
    apb_write(REG_TENANT_MAP0 + 12'h4, map_words[1]);
    for (int t = 0; t < TENANTS; t++) apb_write(REG_TENANT_ACT_LIMIT0 + 12'(4 * t), 32'(100 + t));
    write_field("MODE", "MODE", 'h10);
    write_field("PD_IDLE", "CYCLES", 'h321);
    request_commit();
    for (int n = 0; n < 2000 && !seen; n++) begin
      @(negedge clk);
      seen = cfg_if.commit;
      check(
          cfg_if.cfg.tenant_map == old_cfg.tenant_map &&
              cfg_if.cfg.tenant_act_limit == old_cfg.tenant_act_limit &&
              cfg_if.cfg.mode == old_cfg.mode && cfg_if.cfg.pd_idle == old_cfg.pd_idle,
          "active set changed before the commit cycle");
    end
    check(seen, "no commit");
    @(negedge clk);
    for (int k = 0; k < NUM_REQ_CLASSES; k++) begin
      int expected = int'((map_words[k/8] >> (4 * (k % 8))) & ((32'd1 << map_bits()) - 1));
      check(int'(cfg_if.cfg.tenant_map[k]) == expected, $sformatf(
            "class %0d maps to tenant %0d after the commit, expected %0d",
            k,
            cfg_if.cfg.tenant_map[k],
            expected
            ));
    end
    for (int t = 0; t < TENANTS; t++) begin
      check(int'(cfg_if.cfg.tenant_act_limit[t]) == 100 + t, $sformatf(
            "tenant %0d limit %0d after the commit", t, cfg_if.cfg.tenant_act_limit[t]));
    end
    check(cfg_if.cfg.mode == 5'h10 && cfg_if.cfg.pd_idle == 16'h321,
          "MODE or PD_IDLE not committed with the tenant fields");
    next_cycle();
    write_shadow_resets();
    commit_now();
  endtask

  task automatic test_random_commits(int count);
    logic [31:0] data;
    bit err;
    int clamped = 0;
    test_name = "random commits";
    for (int n = 0; n < count; n++) begin
      write_random_shadow();
      if (n % 4 == 0) apb_write(REG_CLAMP_FLAGS0, 32'hFFFF_FFFF);
      commit_now();
      if (ref_model.new_count != 0) clamped++;
      read_back_all();
      apb_read(REG_CLAMP_FLAGS0, data, err);
      apb_read(REG_CLAMP_FLAGS1, data, err);
      apb_read(REG_CLAMP_FLAGS2, data, err);
      apb_read(REG_CLAMP_COUNT, data, err);
      apb_read(REG_INT_STATUS, data, err);
    end
    check(clamped > count / 2, $sformatf("only %0d of %0d random commits clamped", clamped, count));
  endtask

  task automatic test_commit_while_pending();
    logic [31:0] data;
    bit err;
    int commits_before;
    test_name = "commit while pending";
    write_shadow_resets();
    write_field("WINDOW", "BUCKET_LEN", 16);
    commit_now();
    apb_write(REG_PD_IDLE, 32'h1111);
    request_commit();
    apb_write(REG_PD_IDLE, 32'h2222);
    commits_before = commits;
    apb_write(REG_CTRL, 32'h1, 4'h1);
    apb_read(REG_CTRL, data, err);
    check(data == 1, "CTRL.COMMIT does not read 1 while pending");
    wait_commit();
    check(commits == commits_before + 1, "the second request produced a commit of its own");
    check(ref_model.active_field("PD_IDLE", "CYCLES") == 'h1111,
          "active PD_IDLE is not the snapshot");
    wait_cycles(3 * (SANITIZE_MAX + 16));
    check(commits == commits_before + 1, "a commit followed the ignored request");
    apb_read(REG_CTRL, data, err);
    check(data == 0, "CTRL.COMMIT set after the commit");
    apb_read(REG_PD_IDLE + 12'h400, data, err);
    apb_read(REG_PD_IDLE, data, err);
  endtask

  // Puts a write on every bucket end after a commit request until one lands in the commit cycle
  task automatic race_commit(string label, logic [11:0] addr, int length, bit force_cause = 0,
                             logic [13:0] cause = '0);
    logic [31:0] rdata;
    bit err;
    int done_cycle;
    bit hit = 0;
    int value = 0;
    test_name = {"commit cycle: ", label};
    write_shadow_resets();
    write_field("WINDOW", "BUCKET_LEN", length);
    commit_now();
    write_field("RANK_ACT_LIMIT1", "LIMIT", 0);
    write_field("MIN_SHARE", "SHARE", 0);
    write_field("RH_BURST", "BURST", 0);
    request_commit();
    while (ref_model.pending) begin
      next_cycle();
      if (cycles_to_end() != 1 || !ref_model.pending) continue;
      value++;
      if (force_cause) begin
        cause_cycle = cycle + 1;
        cause_bits  = cause;
      end
      apb_now(1'b1, addr, (addr == REG_PD_IDLE) ? 32'(value) : 32'hFFFF_FFFF, 4'hF, 3'b001, rdata,
              err, done_cycle);
      if (done_cycle == commit_cycle) hit = 1;
    end
    cause_cycle = -1;
    check(hit, "no write landed in the commit cycle");
    if (addr == REG_PD_IDLE) begin
      check(ref_model.active_field("PD_IDLE", "CYCLES") == 512,
            "active PD_IDLE took a later write");
      apb_read(REG_PD_IDLE, rdata, err);
      check(rdata == 32'(value), "shadow PD_IDLE lost the write of the commit cycle");
      apb_read(REG_PD_IDLE + 12'h400, rdata, err);
      check(rdata == 512, "active PD_IDLE is not the snapshot");
    end
    if (addr == REG_CLAMP_COUNT) begin
      apb_read(REG_CLAMP_COUNT, rdata, err);
      check(rdata == ref_model.new_count && rdata != 0, $sformatf(
            "CLAMP_COUNT reads %0d after a clear in the commit cycle, expected %0d",
            rdata,
            ref_model.new_count
            ));
    end
    if (addr == REG_CTRL) begin
      apb_read(REG_CTRL, rdata, err);
      check(rdata == 0, "CTRL.COMMIT reads 1 after a request in the commit cycle");
    end
    if (addr == REG_INT_STATUS) begin
      apb_read(REG_INT_STATUS, rdata, err);
      check(rdata[1:0] == 2'b11, "INT_STATUS lost a cause of the commit cycle");
      if (force_cause) check((rdata[13:0] & cause) == cause, "INT_STATUS lost a statistics cause");
    end
    if (addr == REG_CLAMP_FLAGS0) begin
      apb_read(REG_CLAMP_FLAGS0, rdata, err);
      check(rdata == ref_model.new_flags[31:0] && rdata[6] && rdata[16], $sformatf(
            "CLAMP_FLAGS0 reads 0x%08h after a clear in the commit cycle", rdata));
    end
    if (addr == REG_CLAMP_FLAGS2) begin
      apb_read(REG_CLAMP_FLAGS2, rdata, err);
      check(rdata == 32'(ref_model.new_flags[NUM_FLAGS-1:64]) && rdata[CLF_RH_BURST-64], $sformatf(
            "CLAMP_FLAGS2 reads 0x%08h after a clear in the commit cycle", rdata));
    end
  endtask

  task automatic test_races();
    race_commit("shadow write", REG_PD_IDLE, 4);
    race_commit("shadow write, long bucket", REG_PD_IDLE, 64);
    race_commit("CLAMP_COUNT clear", REG_CLAMP_COUNT, 8);
    race_commit("INT_STATUS clear", REG_INT_STATUS, 5);
    race_commit("CLAMP_FLAGS0 clear", REG_CLAMP_FLAGS0, 6);
    race_commit("CLAMP_FLAGS2 clear", REG_CLAMP_FLAGS2, 7);
    race_commit("INT_STATUS clear with statistics causes", REG_INT_STATUS, 4, 1, 14'h3FFC);
    begin
      int commits_before = commits;
      race_commit("CTRL request", REG_CTRL, 4);
      wait_cycles(2 * (SANITIZE_MAX + 4));
      check(commits == commits_before + 2, "a request in the commit cycle was not ignored");
    end
  endtask

  // Cause bits written 1 in the cycle the statistics unit raises them stay set
  task automatic test_cause_clear_race();
    logic [31:0] rdata;
    bit err;
    int done_cycle;
    test_name = "INT_STATUS clear with a cause";
    for (int n = 0; n < 20; n++) begin
      logic [13:0] bits = 14'($urandom()) & 14'h3FFC;
      next_cycle();
      cause_cycle = cycle + 1;
      cause_bits  = bits;
      apb_now(1'b1, REG_INT_STATUS, 32'h3FFF, 4'hF, 3'b001, rdata, err, done_cycle);
      check(done_cycle == cause_cycle, "clear and cause not in one cycle");
      apb_read(REG_INT_STATUS, rdata, err);
      check(rdata[13:0] == bits, $sformatf(
            "INT_STATUS 0x%03h after clear and cause 0x%03h", rdata, bits));
    end
    cause_cycle = -1;
  endtask

  task automatic test_timebase();
    int start;
    int mark;
    test_name = "timebase";
    write_shadow_resets();

    // A new length applies from the bucket after the commit
    for (int i = 0; i < 5; i++) begin
      int lengths[5] = '{37, 4, 256, 5, 64};
      int first_end;
      write_field("WINDOW", "BUCKET_LEN", lengths[i]);
      commit_now();
      mark = commit_cycle;
      while (!(cfg_if.bucket_end && cycle > mark)) @(negedge clk);
      first_end = cycle;
      check(first_end - mark == lengths[i], $sformatf(
            "first bucket after the commit lasted %0d, expected %0d", first_end - mark, lengths[i]
            ));
      wait_cycles(3 * lengths[i]);
    end

    // K of 10 windows, then lowered to 3 after 6 windows were counted
    write_field("WINDOW", "BUCKET_LEN", 4);
    write_field("EST_PERIOD", "PERIOD", 640);
    commit_now();
    check(ref_model.windows == 10, "K is not 10");
    start = period_ends;
    while (period_ends == start) next_cycle();
    while (tb_seen < 6) next_cycle();
    write_field("EST_PERIOD", "PERIOD", 192);
    commit_now();
    check(tb_seen >= 3, "the lowered K is not below the windows counted");
    begin
      int windows_before = window_ends;
      int periods_before = period_ends;
      while (window_ends == windows_before) next_cycle();
      check(period_ends == periods_before + 1,
            "a lowered K did not end the period at the next window end");
    end
    wait_cycles(64 * 8);

    // K of 1
    write_field("EST_PERIOD", "PERIOD", 64);
    commit_now();
    start = window_ends;
    mark  = period_ends;
    wait_cycles(64 * 5);
    check(window_ends - start == period_ends - mark && window_ends > start,
          "K = 1 does not end a period per window");

    // K raised while counting
    write_field("EST_PERIOD", "PERIOD", 64 * 7);
    commit_now();
    wait_cycles(64 * 20);
    check(period_ends > mark, "no period end");
    write_shadow_resets();
    commit_now();
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    bit err;
    test_name = "interrupts";
    apb_write(REG_INT_STATUS, 32'h3FFF);
    apb_write(REG_INT_ENABLE, 32'h2);
    write_field("PD_IDLE", "CYCLES", 77);
    commit_now();
    check(irq == 1, "irq not raised by COMMIT_DONE");
    apb_write(REG_INT_STATUS, 32'h2);
    wait_cycles(1);
    check(irq == 0, "irq not lowered by clearing COMMIT_DONE");
    apb_write(REG_INT_ENABLE, 32'h0);
    cause_rate = 40;
    for (int n = 0; n < 300; n++) begin
      case ($urandom_range(
          3, 0
      ))
        0: apb_write(REG_INT_ENABLE, $urandom(), 4'($urandom()));
        1: apb_write(REG_INT_STATUS, $urandom(), 4'($urandom()));
        default: apb_read(REG_INT_STATUS, data, err);
      endcase
      if (n % 50 == 0) commit_now();
    end
    cause_rate = 0;
    apb_write(REG_INT_ENABLE, 32'h0);
    apb_write(REG_INT_STATUS, 32'h3FFF);
  endtask

  task automatic test_reset_mid_transfer();
    logic [31:0] data;
    bit err;
    int done_cycle;
    test_name = "reset in a transfer";

    // Local write: reset arrives in the access phase and is held with the bus still selected
    apb_write(REG_PD_IDLE, 32'h0BAD);
    next_cycle();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = REG_EW_BG1;
    pwdata  = 32'h7777;
    pstrb   = 4'hF;
    pprot   = 3'b001;
    next_cycle();
    penable = 1'b1;
    rst_n   = 1'b0;
    wait_cycles(3);
    bus_idle();
    next_cycle();
    rst_n = 1'b1;
    apb_read(REG_EW_BG1, data, err);
    check(data == 60, $sformatf("EW_BG1 reads 0x%0h after reset in its write", data));
    apb_read(REG_PD_IDLE, data, err);
    check(data == 512, "PD_IDLE not back to its reset value");

    // Statistics read still waiting for its acknowledge
    stub_delay_max = 0;
    apb_read(12'h804, data, err);
    next_cycle();
    stub_delay_min = 40;
    stub_delay_max = 40;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'h808;
    pprot   = 3'b000;
    next_cycle();
    penable = 1'b1;
    wait_cycles(4);
    rst_n = 1'b0;
    wait_cycles(2);
    bus_idle();
    next_cycle();
    rst_n          = 1'b1;
    stub_delay_min = 0;
    stub_delay_max = 3;
    apb_read(12'h80C, data, err);
    check(data == stub_data(12'h80C) && !err, "statistics read after reset");

    // Commit pending at reset is dropped
    write_field("PD_IDLE", "CYCLES", 99);
    request_commit();
    wait_cycles(10);
    next_cycle();
    rst_n = 1'b0;
    wait_cycles(2);
    rst_n = 1'b1;
    begin
      int commits_before = commits;
      wait_cycles(SANITIZE_MAX + 2 * 64);
      check(commits == commits_before, "a commit pending at reset completed after it");
    end
    apb_read(REG_CTRL, data, err);
    check(data == 0, "CTRL.COMMIT set after reset");
    read_back_all();

    // Access right after a reset released in a transfer
    next_cycle();
    rst_n = 1'b0;
    wait_cycles(2);
    rst_n = 1'b1;
    apb_now(1'b0, REG_WINDOW + 12'h400, 32'h0, 4'h0, 3'b000, data, err, done_cycle);
    check(data == 64 && !err, "active WINDOW read in the first cycle after reset");
  endtask

  task automatic test_status();
    logic [31:0] data;
    bit err;
    test_name = "STATUS";
    for (int n = 0; n < 40; n++) begin
      next_cycle();
      status_src       = 2'($urandom_range(2, 0));
      status_lost      = 2'($urandom());
      status_emergency = 1'($urandom());
      status_step0     = 3'($urandom_range(4, 0));
      status_step1     = 3'($urandom_range(4, 0));
      status_safe      = 1'($urandom());
      status_in_force  = 1'($urandom());
      apb_read(REG_STATUS, data, err);
    end
    next_cycle();
    status_at_rest();
  endtask

  initial begin
    int random_commits;
    random_commits = 150;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("regs=%s", regs_file));
    void'($value$plusargs("commits=%d", random_commits));
    void'($urandom(seed));
    ref_model        = new();
    status_at_rest();
    rst_n            = 1'b0;
    bus_idle();
    wait_cycles(5);
    rst_n = 1'b1;

    test_header_resets();
    test_first_access_after_reset();
    test_status();
    test_access_types();
    test_pprot();
    test_slverr();
    test_stats_bus();
    test_directed_rules();
    test_absent_slots();
    test_absent_tenants();
    test_tenant_commit();
    test_random_commits(random_commits);
    test_commit_while_pending();
    test_races();
    test_cause_clear_race();
    test_timebase();
    test_interrupts();
    test_reset_mid_transfer();
    wait_cycles(4);

    test_name = "end";
    check(commits > 100, $sformatf("only %0d commits", commits));
    $display(
        "tb_csr seed %0d: %0d checks, %0d commits (latency %0d to %0d cycles), %0d bucket ends, %0d window ends, %0d period ends, %0d errors",
        seed, checks, commits, commit_latency_min, commit_latency_max, bucket_ends, window_ends,
        period_ends, errors);
    $display("tb_csr seed %0d: %0d ranks per subchannel, %0d tenants, %0d directed cases left out",
             seed, RANKS, TENANTS, directed_left_out);
    $display("tb_csr seed %0d: sanitizing took at most %0d cycles", seed, sanitize_max);
    if (errors == 0 && checks > 0) begin
      $display("tb_csr seed %0d: PASS", seed);
      $finish;
    end else begin
      $display("tb_csr seed %0d: FAIL", seed);
      $fatal(1, "tb_csr failed");
    end
  end

endmodule
