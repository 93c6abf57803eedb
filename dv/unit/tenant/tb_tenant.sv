// Unit testbench of tq_tenant against tenant_ref_pkg, with small gate and split-flag models.
`include "tq_tb_idle.svh"

module tb_tenant;
  import tq_pkg::*;
  import tenant_ref_pkg::*;

  localparam int RANDOM_CYCLES = 60_000;
  localparam int REPORT_LIMIT = 20;
  localparam int FAIL_LIMIT = 200;

  logic clk;
  logic rst_n;

  tq_cfg_if cfg_if ();
  tq_issue_if issue_if ();
  tq_cand_if cand_if ();
  tq_tenant_if tenant_if ();

  tq_tenant u_tenant (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if.unit),
      .issue_if (issue_if.unit),
      .cand_if  (cand_if.unit),
      .tenant_if(tenant_if.tenant)
  );

  // The checker is bound at tq_decide in the block, so it is placed here by hand
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] min_share_ok;

  tq_tenant_chk u_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane          (issue_if.lane),
      .min_share_ok  (min_share_ok),
      .commit        (cfg_if.commit),
      .bucket_end    (cfg_if.bucket_end),
      .bucket        (cfg_if.bucket),
      .mode_on       (cfg_if.cfg.mode[MODE_TENANT]),
      .bucket_len    (cfg_if.cfg.bucket_len),
      .ramp_step     (cfg_if.cfg.ramp_act),
      .tenant_map    (cfg_if.cfg.tenant_map),
      .tenant_limit  (cfg_if.cfg.tenant_act_limit),
      .demand        (cand_if.demand_tenant),
      .split_priority(tenant_if.split_priority),
      .reserve       (tenant_if.reserve),
      .reserve_tenant(tenant_if.reserve_tenant),
      .limit         (u_tenant.limit),
      .allow         (tenant_if.allow),
      .sum           (tenant_if.sum),
      .reached       (tenant_if.reached)
  );

  tq_tb_clock u_clock (.clk(clk));

  // TESTBENCH STATE
  typedef struct {
    bit valid;
    bit act;       // an activate, otherwise a read
    int req_class;
    int tenant;    // from the map of the cycle in which the tap shows the offer
    int rank;
    bit expired;   // the starvation guard would force it
  } cand_s;

  tenant_ref model;
  int unsigned seed;
  longint cycle;
  bit started;
  cand_s cand[NUM_SUBCH][NUM_CAND];  // decided in this cycle
  cand_s ahead[NUM_SUBCH][NUM_CAND];  // shown by the tap in this cycle
  int lead;  // split priority driven in this cycle
  int other_block_percent;  // activates another throttle refuses
  cycle_s bus;

  // Split flags as tq_act_budget keeps them, for the priority and the reservations
  bit flag_drive;  // priority and reservations from the flags, otherwise as set by the case
  bit flag[NUM_SUBCH];
  longint flag_since[NUM_SUBCH];
  int flag_tenant[NUM_SUBCH];
  bit turn;
  bit split[NUM_SUBCH];  // an activate withheld on its tenant permit in this cycle
  int split_tenant[NUM_SUBCH];
  bit act_passed[NUM_SUBCH];
  bit reserve[NUM_SUBCH];  // driven while the flags are not
  int reserve_tenant[NUM_SUBCH];

  int unsigned checks;
  int unsigned mismatches;
  int unsigned checker_fires;
  int unsigned tb_errors;
  int unsigned acts_passed;
  int unsigned acts_withheld;
  int unsigned forced_passes;
  int unsigned share_passes;
  int unsigned resets;
  int unsigned commits;

  `include "budget_tb_common.svh"

  function automatic int checker_flags();
    int flags;
    flags = $countones(u_chk.sum_mismatch);
    flags += $countones(u_chk.split_over);
    flags += $countones(u_chk.split_short);
    flags += $countones(u_chk.split_contest);
    flags += $countones(u_chk.not_unbound);
    flags += $countones(u_chk.ramp_tighten);
    flags += $countones(u_chk.ramp_rise);
    flags += $countones(u_chk.ramp_restart);
    flags += $countones(u_chk.reached_wrong);
    flags += $countones(u_chk.act_unpermitted);
    return flags;
  endfunction

  // CONFIGURATION
  task automatic set_defaults();
    cfg_if.cfg            = '0;
    cfg_if.cfg.bucket_len = BUCKET_LEN_W'(4);
    cfg_if.cfg.ramp_act   = ACT_LIMIT_W'(8);
    for (int u = 0; u < NUM_TENANTS; u++) cfg_if.cfg.tenant_act_limit[u] = ACT_LIMIT_W'(4096);
    for (int c = 0; c < NUM_REQ_CLASSES; c++) cfg_if.cfg.tenant_map[c] = TENANT_W'(c % NUM_TENANTS);
    commit_pending = 1'b0;
    other_block_percent = 0;
    min_share_ok = '0;
    lead = 0;
    flag_drive = 1'b0;
    reserve = '{default: 0};
    reserve_tenant = '{default: 0};
  endtask

  function automatic cfg_s model_cfg();
    cfg_s c;
    c.mode = cfg_if.cfg.mode[MODE_TENANT];
    c.bucket_len = int'(cfg_if.cfg.bucket_len);
    c.ramp_step = int'(cfg_if.cfg.ramp_act);
    foreach (c.map[k]) c.map[k] = int'(cfg_if.cfg.tenant_map[k]);
    foreach (c.limit[u]) c.limit[u] = int'(cfg_if.cfg.tenant_act_limit[u]);
    return c;
  endfunction

  // CANDIDATES
  task automatic clear_ahead();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) ahead[s][c] = '{0, 0, 0, 0, 0, 0};
    end
  endtask

  // Puts a candidate in the next offer
  task automatic put(int s, int c, bit act, int req_class, int rank, bit expired = 0);
    ahead[s][c] = '{1, act, req_class, 0, rank, expired};
  endtask

  // The tap maps the next offer's classes through the map in force and counts its activates
  task automatic show_demand();
    cand_if.demand_tenant = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int acts[NUM_TENANTS] = '{default: 0};
      for (int c = 0; c < NUM_CAND; c++) begin
        ahead[s][c].tenant = int'(cfg_if.cfg.tenant_map[ahead[s][c].req_class]);
        if (ahead[s][c].valid && ahead[s][c].act) acts[ahead[s][c].tenant]++;
      end
      for (int u = 0; u < NUM_TENANTS; u++) begin
        bus.demand[s][u] = (acts[u] > 2) ? 2 : acts[u];
        cand_if.demand_tenant[s][u] = ALLOW_W'(bus.demand[s][u]);
      end
    end
  endtask

  // GATE MODEL
  // Passes the first candidates in order, two at most, with the tenant permits in force. Another
  // throttle refuses an activate at random. A rank passes one activate per offer.
  task automatic decide();
    issue_if.lane = '0;
    issue_if.split_out = '0;
    issue_if.tenant_out = '0;
    foreach (bus.acts[u]) bus.acts[u] = 0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int passes = 0;
      int tenant_acts[NUM_TENANTS] = '{default: 0};
      bit rank_act[NUM_RANKS] = '{default: 0};
      split[s] = 0;
      split_tenant[s] = 0;
      act_passed[s] = 0;
      for (int c = 0; c < NUM_CAND; c++) begin
        bit permit;
        bit forced;
        bit tenant_short;
        int u;
        int r;
        if (!cand[s][c].valid || passes == NUM_PASS) continue;
        u = cand[s][c].tenant;
        r = cand[s][c].rank;
        tenant_short = 0;
        if (cand[s][c].act) begin
          if (rank_act[r]) continue;
          tenant_short = int'(tenant_if.allow[s][u]) < tenant_acts[u] + 1;
          permit = min_share_ok[s][r] || (!tenant_short && !chance(other_block_percent));
        end else begin
          permit = 1;
        end
        forced = !permit && cand[s][c].expired;
        if (permit || forced) begin
          issue_if.lane[s][passes].valid = 1'b1;
          issue_if.lane[s][passes].cls = cand[s][c].act ? CLS_ACT : CLS_RD;
          issue_if.lane[s][passes].rank = RANK_W'(r);
          issue_if.lane[s][passes].tenant = TENANT_W'(u);
          issue_if.lane[s][passes].forced = forced;
          issue_if.lane[s][passes].index = CAND_W'(c);
          passes++;
          if (cand[s][c].act) begin
            rank_act[r] = 1;
            tenant_acts[u]++;
            bus.acts[u]++;
            acts_passed++;
            act_passed[s] = 1;
            if (forced) forced_passes++;
            if (min_share_ok[s][r] && int'(tenant_if.allow[s][u]) < tenant_acts[u]) share_passes++;
          end
        end else begin
          acts_withheld++;
          if (!min_share_ok[s][r] && tenant_short) begin
            issue_if.tenant_out[s][c] = 1'b1;
            issue_if.split_out[s][c] = 1'b1;
            if (!split[s]) split_tenant[s] = u;
            split[s] = 1;
          end
        end
      end
    end
  endtask

  // SPLIT FLAGS
  // The flags at the end of the last cycle are the reservations, and the flags after this
  // cycle's update give the priority.
  task automatic drive_reserve();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      if (flag_drive) begin
        reserve[s] = flag[s];
        reserve_tenant[s] = flag_tenant[s];
      end
      tenant_if.reserve[s] = reserve[s];
      tenant_if.reserve_tenant[s] = TENANT_W'(reserve_tenant[s]);
      bus.reserve[s] = reserve[s];
      bus.reserve_tenant[s] = reserve_tenant[s];
    end
  endtask

  task automatic update_flags();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      if (act_passed[s]) begin
        flag[s] = 0;
      end else if (split[s] && !flag[s]) begin
        flag[s] = 1;
        flag_since[s] = cycle;
        flag_tenant[s] = split_tenant[s];
      end
    end
    if (flag_drive) begin
      if (flag[0] != flag[1]) lead = flag[1] ? 1 : 0;
      else if (flag[0] && flag_since[0] != flag_since[1])
        lead = (flag_since[0] < flag_since[1]) ? 0 : 1;
      else lead = turn;
    end
    turn = !turn;
  endtask

  task automatic reset_flags();
    flag = '{default: 0};
    flag_since = '{default: 0};
    flag_tenant = '{default: 0};
    turn = 0;
  endtask

  // COMPARE
  task automatic compare();
    for (int u = 0; u < NUM_TENANTS; u++) begin
      checks += 4;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (int'(tenant_if.allow[s][u]) != model.allow[s][u])
          mismatch($sformatf("allow[%0d][%0d]", s, u), model.allow[s][u], tenant_if.allow[s][u]);
      end
      if (int'(tenant_if.sum[u]) != model.sum[u])
        mismatch($sformatf("sum[%0d]", u), model.sum[u], tenant_if.sum[u]);
      if (tenant_if.reached[u] !== model.reached[u])
        mismatch($sformatf("reached[%0d]", u), model.reached[u], tenant_if.reached[u]);
    end
  endtask

  // CYCLE
  // Inputs are driven after the falling edge. The outputs in force are compared, the model takes
  // the cycle, and the rising edge closes it. The limit in force is compared after the model step.
  task automatic tick();
    bit in_reset;
    drive_timebase();
    bus.bucket_end = cfg_if.bucket_end;
    bus.commit = cfg_if.commit;
    drive_reserve();
    show_demand();
    decide();
    in_reset = !rst_n;
    if (in_reset) reset_flags();
    else update_flags();
    tenant_if.split_priority = lead[0];
    bus.lead = lead;
    #1;
    score_cycle();

    if (in_reset) begin
      model.reset();
    end else begin
      model.step(bus, model_cfg());
      for (int u = 0; u < NUM_TENANTS; u++) begin
        checks++;
        if (int'(u_tenant.limit[u]) != model.limit[u])
          mismatch($sformatf("limit[%0d]", u), model.limit[u], u_tenant.limit[u]);
      end
    end

    @(negedge clk);
    advance_timebase(in_reset);
    cand = ahead;
    clear_ahead();
    // Lets the new configuration settle, so a check after the tick reads this cycle's limit
    #1;
  endtask

  // Runs until a commit requested now has landed, and the cycle after it
  task automatic commit_now(cfg_t next);
    request_commit(next);
    while (commit_pending) tick();
  endtask

  // RESET
  // Reset cycles carry traffic on the bus, which the reset must override.
  task automatic reset_block(int cycles);
    rst_n = 1'b0;
    resets++;
    repeat (cycles) begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        cand[s][0] = '{1, 1, 0, below(NUM_TENANTS), below(NUM_RANKS), 1};
      end
      tick();
    end
    rst_n = 1'b1;
  endtask

  // One activate of the class on each subchannel, or only on the given one
  task automatic put_acts(int req_class, int subch = -1);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      if (subch < 0 || subch == s) put(s, 0, 1, req_class, 0);
    end
  endtask

  // Takes back the offer that the tap has shown, before the gate decides it
  task automatic drop_offer();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) cand[s][c] = '{0, 0, 0, 0, 0, 0};
    end
  endtask

  function automatic int limit_of(int u);
    return int'(u_tenant.limit[u]);
  endfunction

  // DIRECTED: WINDOW ROLL-OVER
  // Three activates of tenant 1 in bucket 1 stay in its sum until bucket 1 drops at the end of
  // bucket 16, and are charged whatever the mode.
  task automatic case_rollover();
    set_defaults();
    reset_block(2);
    run_to(0, 3);
    for (int i = 0; i < 3; i++) begin
      put(i % 2, 1, 1, 1, i, 1);
      tick();
    end
    tick();
    expect_value("rollover: sum after three", tenant_if.sum[1], 3);
    run_to(16, 3);
    expect_value("rollover: sum in the last cycle of bucket 16", tenant_if.sum[1], 3);
    tick();
    expect_value("rollover: sum in the first cycle of bucket 17", tenant_if.sum[1], 0);
  endtask

  // DIRECTED: MODE SET, LIMIT LOWERED AND THE RAMP BACK
  // With BUCKET_LEN 16 the ceiling 4W is 1024. A commit sets MODE.TENANT with a limit of 20 for
  // tenant 2 at a bucket end c. The new values are active in c + 1, the target in c + 2, and L_2
  // is 20 in c + 3. The limit is then lowered to 1 (what a zero becomes), and tenant 2 is held at
  // its window. Clearing the mode ramps L_2 back by RAMP.ACT_STEP 64 per bucket end, 16 steps up
  // to 4W, where tenant 2 is unbound again.
  task automatic case_ramp();
    cfg_t next;
    int steps;
    int last;
    set_defaults();
    cfg_if.cfg.bucket_len = BUCKET_LEN_W'(16);
    cfg_if.cfg.ramp_act = ACT_LIMIT_W'(64);
    reset_block(2);
    quiet(3);
    expect_value("ramp: at the ceiling after reset", limit_of(2), 1024);
    expect_value("ramp: unbound", tenant_if.allow[0][2], 2);
    next = cfg_if.cfg;
    next.mode[MODE_TENANT] = 1'b1;
    next.tenant_act_limit[2] = ACT_LIMIT_W'(20);
    request_commit(next);
    while (!cfg_if.commit) tick();
    expect_value("ramp: limit in c + 1", limit_of(2), 1024);
    tick();
    expect_value("ramp: limit in c + 2", limit_of(2), 1024);
    tick();
    expect_value("ramp: limit in c + 3", limit_of(2), 20);

    // Tenant 2 at its limit: 20 activates, then it is held
    for (int i = 0; i < 30; i++) begin
      put_acts(2);
      tick();
    end
    expect_value("ramp: held at the limit", tenant_if.sum[2], 20);

    // Lowered to 1 mid-window: the window keeps its 20
    next = cfg_if.cfg;
    next.tenant_act_limit[2] = ACT_LIMIT_W'(1);
    commit_now(next);
    quiet(3);
    expect_value("ramp: lowered to 1", limit_of(2), 1);
    expect_value("ramp: window kept", tenant_if.sum[2], 20);
    expect_value("ramp: closed", int'(tenant_if.allow[0][2]) + int'(tenant_if.allow[1][2]), 0);

    // Mode cleared: the ceiling is reached by steps of 64 at bucket ends
    next = cfg_if.cfg;
    next.mode[MODE_TENANT] = 1'b0;
    commit_now(next);
    steps = 0;
    last = limit_of(2);
    for (int i = 0; i < 16 * 20; i++) begin
      if (limit_of(2) != last) begin
        expect_value("ramp: rise within the step", (limit_of(2) - last <= 64) ? 1 : 0, 1);
        expect_value("ramp: rise at a bucket start", bucket_cycle, 0);
        last = limit_of(2);
        steps++;
      end
      tick();
    end
    expect_value("ramp: steps to the ceiling", steps, 16);
    expect_value("ramp: at the ceiling", limit_of(2), 1024);
    expect_value("ramp: unbound again", tenant_if.allow[1][2], 2);
  endtask

  // DIRECTED: REMAP WITH A GAIN (T3)
  // Classes 0 to 3 on tenant 0 at its limit of 40, class 3 replaying on both subchannels. A
  // commit moves class 3 to idle tenant 7 (limit 512 in the full build, the last tenant here).
  // The idle tenant restarts at its window sum of 0 and ramps by 4 per bucket, so the backlog
  // leaves at the ramp and never at full width.
  task automatic case_remap();
    cfg_t next;
    int idle;
    int passed;
    idle = NUM_TENANTS - 1;
    set_defaults();
    cfg_if.cfg.mode[MODE_TENANT] = 1'b1;
    cfg_if.cfg.ramp_act = ACT_LIMIT_W'(4);
    cfg_if.cfg.bucket_len = BUCKET_LEN_W'(16);
    for (int c = 0; c < NUM_REQ_CLASSES; c++) begin
      cfg_if.cfg.tenant_map[c] = TENANT_W'((c < 4) ? 0 : 1);
    end
    cfg_if.cfg.tenant_act_limit[0] = ACT_LIMIT_W'(40);
    cfg_if.cfg.tenant_act_limit[idle] = ACT_LIMIT_W'(512);
    reset_block(2);
    quiet(3);
    for (int i = 0; i < 60; i++) begin
      put_acts(3);
      tick();
    end
    expect_value("remap: tenant 0 held", tenant_if.sum[0], 40);
    next = cfg_if.cfg;
    next.tenant_map[3] = TENANT_W'(idle);
    request_commit(next);
    while (!cfg_if.commit) begin
      put_acts(3);
      tick();
    end
    expect_value("remap: restarted at the sum of the commit cycle", limit_of(idle), 0);
    passed = 0;
    for (int i = 0; i < 16 * 4; i++) begin
      put_acts(3);
      tick();
      passed += int'(issue_if.lane[0][0].valid) + int'(issue_if.lane[1][0].valid);
    end
    // Four bucket ends of the ramp take the limit to 16, and nothing leaves the window
    expect_value("remap: passes within the ramp", (passed <= 16) ? 1 : 0, 1);
    expect_value("remap: the ramp lets some pass", (passed > 0) ? 1 : 0, 1);
    $display("remap: %0d activates of the moved class in 4 buckets", passed);
  endtask

  // DIRECTED: SHARED PRIORITY AND DEMAND (T1, T4)
  // Tenant 0 with one unit of headroom and an activate on each subchannel gives the unit to the
  // subchannel that the channel split favours, for either priority. Tenant 2 with a headroom of 2
  // and both activates on subchannel 0 gets both on subchannel 0.
  task automatic case_split();
    cfg_t next;
    set_defaults();
    cfg_if.cfg.mode[MODE_TENANT] = 1'b1;
    cfg_if.cfg.bucket_len = BUCKET_LEN_W'(256);
    cfg_if.cfg.tenant_act_limit[0] = ACT_LIMIT_W'(5);
    cfg_if.cfg.tenant_act_limit[2] = ACT_LIMIT_W'(6);
    reset_block(2);
    quiet(3);
    for (int i = 0; i < 2; i++) begin
      put_acts(0);
      put(0, 1, 1, 2, 1);
      put(1, 1, 1, 2, 1);
      tick();
    end
    tick();
    expect_value("split: tenant 0 sum", tenant_if.sum[0], 4);
    expect_value("split: tenant 2 sum", tenant_if.sum[2], 4);
    for (int p = 0; p < NUM_SUBCH; p++) begin
      lead = p;
      put_acts(0);
      tick();
      expect_value($sformatf("split T1: priority %0d gets the unit", p), tenant_if.allow[p][0], 1);
      expect_value($sformatf("split T1: priority %0d other", p), tenant_if.allow[1-p][0], 0);
      drop_offer();
    end

    // Subchannel 1 reserves tenant 0 and C1 shows an activate of subchannel 0 only. The reserved
    // tenant keeps its unit for subchannel 1, and a reservation of another tenant leaves it to the
    // demand.
    lead = 1;
    reserve = '{0, 1};
    reserve_tenant = '{0, 0};
    put(0, 0, 1, 0, 0);
    tick();
    expect_value("split reserve: reserved subchannel gets the unit", tenant_if.allow[1][0], 1);
    expect_value("split reserve: other subchannel", tenant_if.allow[0][0], 0);
    drop_offer();
    reserve_tenant = '{0, 2};
    put(0, 0, 1, 0, 0);
    tick();
    expect_value("split reserve: other tenant reserved, demand served", tenant_if.allow[0][0], 1);
    expect_value("split reserve: other tenant reserved, no demand", tenant_if.allow[1][0], 0);
    drop_offer();
    reserve = '{0, 0};
    reserve_tenant = '{0, 0};

    lead = 1;
    put(0, 0, 1, 2, 2);
    put(0, 2, 1, 2, 3);
    tick();
    expect_value("split T4: both on subchannel 0", tenant_if.allow[0][2], 2);
    expect_value("split T4: none on subchannel 1", tenant_if.allow[1][2], 0);
    tick();
    expect_value("split T4: both passed", int'(issue_if.lane[0][0].valid) +
                 int'(issue_if.lane[0][1].valid), 2);
    lead = 0;
  endtask

  // DIRECTED: LAST UNIT OF A TENANT (T1 WITH THE RESERVATION)
  // Tenant 0 is kept at its limit of 15, and every bucket end frees one unit. Subchannel 0 asks
  // for tenant 0 every cycle and subchannel 1 replays an activate of tenant 0 every 4 cycles, at
  // each phase of the bucket. Priority and reservations come from the split flags. We count the
  // replays of subchannel 1 that pass: at least a quarter must, and no two in a row may be lost
  // while subchannel 0 passes on a unit.
  task automatic case_last_unit(int phase);
    int b_offers;
    int b_passes;
    int a_passes;
    int lost_run;
    int worst_run;
    set_defaults();
    cfg_if.cfg.mode[MODE_TENANT] = 1'b1;
    cfg_if.cfg.tenant_act_limit[0] = ACT_LIMIT_W'(NUM_BUCKETS - 1);
    reset_block(2);
    flag_drive = 1'b1;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      run_to(b, 1);
      put(b % 2, 0, 1, 0, 0, 1);
      tick();
    end
    run_to(NUM_BUCKETS, 0);
    expect_value($sformatf("last unit phase %0d: window at the limit", phase), tenant_if.sum[0],
                 NUM_BUCKETS - 1);
    b_offers = 0;
    b_passes = 0;
    a_passes = 0;
    lost_run = 0;
    worst_run = 0;
    for (int i = 0; i < 60 * 4; i++) begin
      put(0, 0, 1, 0, 0);
      if ((i + 1) % 4 == phase) put(1, 0, 1, 0, 0);
      tick();
      if (issue_if.lane[0][0].valid) a_passes++;
      if (i % 4 == phase && i >= 8) begin
        b_offers++;
        if (issue_if.lane[1][0].valid) begin
          b_passes++;
          lost_run = 0;
        end else if (issue_if.lane[0][0].valid) begin
          lost_run++;
          if (lost_run > worst_run) worst_run = lost_run;
        end
      end
    end
    clear_ahead();
    tick();
    $display("last unit phase %0d: subchannel 1 passed %0d of %0d, subchannel 0 passed %0d", phase,
             b_passes, b_offers, a_passes);
    expect_value($sformatf("last unit phase %0d: losses in a row at most 1", phase),
                 (worst_run <= 1) ? 1 : 0, 1);
    expect_value($sformatf("last unit phase %0d: a quarter of the replays pass", phase),
                 (4 * b_passes >= b_offers) ? 1 : 0, 1);
    expect_value($sformatf("last unit phase %0d: subchannel 0 served", phase),
                 (a_passes > 0) ? 1 : 0, 1);
    flag_drive = 1'b0;
  endtask

  // DIRECTED: REACHED PULSE AND UNBOUND MONITOR MODE
  // Tenant 3 with a limit of 6 reaches it on the sixth activate and pulses once, while the minimum
  // share passes its activates beyond the limit. In monitor mode four activates a cycle leave
  // every permit at 2 and no pulse.
  task automatic case_reached();
    int pulses;
    int lowest;
    set_defaults();
    cfg_if.cfg.mode[MODE_TENANT] = 1'b1;
    cfg_if.cfg.bucket_len = BUCKET_LEN_W'(256);
    cfg_if.cfg.tenant_act_limit[3] = ACT_LIMIT_W'(6);
    reset_block(2);
    quiet(3);
    pulses = 0;
    min_share_ok = '1;  // passes beyond the permits, by the minimum share
    for (int i = 0; i < 12; i++) begin
      put_acts(3);
      tick();
      pulses += int'(tenant_if.reached[3]);
    end
    tick();
    pulses += int'(tenant_if.reached[3]);
    min_share_ok = '0;
    expect_value("reached: one pulse", pulses, 1);
    expect_value("reached: sum", tenant_if.sum[3], 24);

    // The reset window has BUCKET_LEN 64, so L_3 starts at the ceiling and is unbound at once
    set_defaults();
    cfg_if.cfg.bucket_len = BUCKET_LEN_W'(64);
    cfg_if.cfg.tenant_act_limit[3] = ACT_LIMIT_W'(6);
    reset_block(2);
    pulses = 0;
    lowest = 2;
    for (int i = 0; i < 40; i++) begin
      put_acts(3);
      put(0, 1, 1, 3, 1);
      put(1, 1, 1, 3, 1);
      tick();
      if (i > 2) begin
        for (int s = 0; s < NUM_SUBCH; s++) begin
          if (int'(tenant_if.allow[s][3]) < lowest) lowest = int'(tenant_if.allow[s][3]);
        end
      end
      pulses += int'(tenant_if.reached[3]);
    end
    expect_value("monitor: unbound permits", lowest, 2);
    expect_value("monitor: no pulse", pulses, 0);
    expect_value("monitor: counted", tenant_if.sum[3], 4 * 39);
  endtask

  // DIRECTED: RESET IN MID-TRAFFIC
  task automatic case_reset();
    set_defaults();
    cfg_if.cfg.mode[MODE_TENANT] = 1'b1;
    cfg_if.cfg.tenant_act_limit[1] = ACT_LIMIT_W'(3);
    reset_block(2);
    quiet(3);
    for (int i = 0; i < 10; i++) begin
      put_acts(1);
      tick();
    end
    reset_block(1);
    expect_value("reset: sum in the first cycle", tenant_if.sum[1], 0);
    expect_value("reset: allow in the first cycle", tenant_if.allow[0][1], 0);
    expect_value("reset: reached in the first cycle", tenant_if.reached[1], 0);
    expect_value("reset: limit in the first cycle", limit_of(1), 4096);
    put_acts(1);
    tick();
    expect_value("reset: reached in the second cycle", tenant_if.reached[1], 0);
  endtask

  // RANDOM TRAFFIC
  int act_percent;
  int load_percent;
  int class_span;
  int expired_percent;
  int share_percent;
  int tight_percent;

  function automatic cfg_t random_cfg();
    cfg_t next;
    next = cfg_if.cfg;
    next.mode[MODE_TENANT] = chance(70);
    next.bucket_len = BUCKET_LEN_W'(chance(80) ? 4 + below(13) : 4 + below(253));
    next.ramp_act = ACT_LIMIT_W'(chance(50) ? 1 + below(8) : 1 + below(200));
    if (chance(60)) begin
      for (int c = 0; c < NUM_REQ_CLASSES; c++) begin
        if (chance(30)) next.tenant_map[c] = TENANT_W'(below(NUM_TENANTS));
      end
    end
    for (int u = 0; u < NUM_TENANTS; u++) begin
      if (chance(tight_percent)) next.tenant_act_limit[u] = ACT_LIMIT_W'(1 + below(60));
      else if (chance(50)) next.tenant_act_limit[u] = ACT_LIMIT_W'(1 + below(2000));
    end
    return next;
  endfunction

  task automatic random_phase();
    act_percent = 40 + below(61);
    load_percent = 30 + below(71);
    class_span = chance(30) ? 1 + below(3) : NUM_REQ_CLASSES;
    expired_percent = chance(50) ? 0 : below(10);
    share_percent = chance(50) ? 0 : below(20);
    other_block_percent = chance(50) ? 0 : below(30);
    tight_percent = 30 + below(60);
    flag_drive = chance(50);
    if (chance(70)) request_commit(random_cfg());
  endtask

  task automatic random_cycle();
    if (chance(2)) begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) min_share_ok[s][r] = chance(share_percent);
      end
    end
    lead = chance(50);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      reserve[s] = chance(30);
      reserve_tenant[s] = below(NUM_TENANTS);
    end
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        if (!chance(load_percent)) continue;
        put(s, c, chance(act_percent), below(class_span), below(NUM_RANKS), chance(expired_percent));
      end
    end
    tick();
  endtask

  task automatic random_run(int cycles);
    int phase_left;
    phase_left = 0;
    for (int i = 0; i < cycles; i++) begin
      if (phase_left == 0) begin
        random_phase();
        phase_left = 200 + below(1500);
      end
      phase_left--;
      if (chance(1) && below(20) == 0) reset_block(1 + below(4));
      else random_cycle();
    end
  endtask

  // Every random run must restart a limit on a class gain, ramp both ways, contest a tenant
  // headroom, pulse, and reach each headroom and the unbound state
  task automatic check_reach();
    expect_value("random run restarted a limit on a class gain", (model.restarts > 0) ? 1 : 0, 1);
    expect_value("random run ramped a limit up", (model.rises > 0) ? 1 : 0, 1);
    expect_value("random run tightened a limit", (model.falls > 0) ? 1 : 0, 1);
    expect_value("random run contested a tenant headroom", (model.contests > 0) ? 1 : 0, 1);
    expect_value("random run raised a demand by a reservation",
                 (model.reserve_raises > 0) ? 1 : 0, 1);
    expect_value("random run pulsed reached", (model.reached_count > 0) ? 1 : 0, 1);
    expect_value("random run had unbound tenants", (model.unbound_cycles > 0) ? 1 : 0, 1);
    for (int h = 0; h <= HEAD_MAX; h++) begin
      expect_value($sformatf("random run reached headroom %0d", h),
                   (model.head_seen[h] > 0) ? 1 : 0, 1);
    end
  endtask

  // SUMMARY
  task automatic finish_run();
    report_verdict("tb_tenant", $sformatf(
                   " acts=%0d/%0d withheld forced=%0d share=%0d restarts=%0d contests=%0d reached=%0d",
                   acts_passed,
                   acts_withheld,
                   forced_passes,
                   share_passes,
                   model.restarts,
                   model.contests,
                   model.reached_count
                   ));
  endtask

  // MAIN
  initial begin
    seed = tq_tb_pkg::seed_from_args();
    model          = new();
    cycle          = 0;
    started        = 1'b0;
    checks         = 0;
    mismatches     = 0;
    checker_fires  = 0;
    tb_errors      = 0;
    acts_passed    = 0;
    acts_withheld  = 0;
    forced_passes  = 0;
    share_passes   = 0;
    resets         = 0;
    commits        = 0;

    timebase_at_rest();
    cand_if.cand      = '0;
    cand_if.now       = '0;
    cand_if.demand_act = '0;
    `TQ_TB_IDLE_ISSUE(issue_if)
    set_defaults();
    reset_flags();
    clear_ahead();
    cand = ahead;
    rst_n = 1'b0;
    @(negedge clk);

    case_rollover();
    case_ramp();
    case_remap();
    case_split();
    for (int phase = 0; phase < 4; phase++) case_last_unit(phase);
    case_reached();
    case_reset();
    set_defaults();
    reset_block(2);
    model.restarts = 0;
    model.rises = 0;
    model.falls = 0;
    model.contests = 0;
    model.reserve_raises = 0;
    model.reached_count = 0;
    model.unbound_cycles = 0;
    model.head_seen = '{default: 0};
    random_run(RANDOM_CYCLES);
    check_reach();
    finish_run();
  end

endmodule
