// Unit testbench of tq_act_budget and tq_cas_limit against budget_ref_pkg, with a small gate model.
module tb_budget;
  import tq_pkg::*;
  import budget_ref_pkg::*;

  localparam int RANDOM_CYCLES = 60_000;
  localparam int REPORT_LIMIT = 20;
  localparam int FAIL_LIMIT = 200;

  logic clk;
  logic rst_n;

  tq_cfg_if cfg_if ();
  tq_issue_if issue_if ();
  tq_limit_if limit_if ();
  tq_budget_if budget_if ();
  tq_cas_if cas_if ();
  tq_therm_if therm_if ();
  tq_cand_if cand_if ();
  tq_tenant_if tenant_if ();

  tq_act_budget u_budget (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if.unit),
      .issue_if (issue_if.unit),
      .limit_if (limit_if.unit),
      .cand_if  (cand_if.unit),
      .tenant_if(tenant_if.budget),
      .budget_if(budget_if.budget)
  );

  tq_cas_limit u_cas (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_if  (cfg_if.unit),
      .issue_if(issue_if.unit),
      .limit_if(limit_if.unit),
      .therm_if(therm_if.unit),
      .cas_if  (cas_if.cas)
  );

  // The qualified emergency level is the one the gate model uses
  assign therm_if.emergency      = emergency;
  assign therm_if.emergency_rise = 1'b0;
  assign therm_if.step           = '0;
  assign therm_if.step_change    = '0;
  assign therm_if.pd_req         = '0;

  // The demand of the next offer and the tenants of this one are read
  assign cand_if.now             = '0;
  assign cand_if.demand_tenant   = '0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TESTBENCH STATE
  typedef struct {
    bit         valid;
    cmd_class_e cls;
    int         rank;
    bit         exempt;   // read or write under a refresh exemption
    bit         expired;  // the starvation guard would force it
    int         tenant;
    int         bank;
    bit         blocked;  // an activate to a bank at RAAMMT
  } cand_s;

  act_budget_ref act_model;
  cas_limit_ref cas_model;
  int unsigned seed;
  longint cycle;
  bit started;
  bit emergency;
  cand_s cand[NUM_SUBCH][NUM_CAND];
  cand_s ahead[NUM_SUBCH][NUM_CAND];  // the next offer, whose demand the tap shows now
  bit lookahead;  // the demand comes from ahead; otherwise the offer is taken to repeat
  int last_priority;  // split priority of the last cycle, for the permits it registered
  bus_t bus;

  int unsigned checks;
  int unsigned mismatches;
  int unsigned checker_fires;
  int unsigned tb_errors;
  int unsigned acts_passed;
  int unsigned acts_withheld;
  int unsigned cols_passed;
  int unsigned cols_withheld;
  int unsigned forced_passes;
  int unsigned min_share_passes;
  int unsigned split_contested;
  int unsigned resets;
  int unsigned commits;
  int unsigned headroom_seen[5];  // cycles by channel headroom 0, 1, 2, 3, 4 or more
  int unsigned older_seen;  // both flags held, one older

  `include "budget_tb_common.svh"

  function automatic int checker_flags();
    int flags;
    flags = $countones(u_budget.u_act_budget_chk.allow_range);
    flags += $countones(u_budget.u_act_budget_chk.subch_over);
    flags += $countones(u_budget.u_act_budget_chk.split_over);
    flags += $countones(u_budget.u_act_budget_chk.split_order);
    flags += $countones(u_budget.u_act_budget_chk.split_short);
    flags += $countones(u_budget.u_act_budget_chk.split_contest);
    flags += $countones(u_budget.u_act_budget_chk.flag_update);
    flags += $countones(u_budget.u_act_budget_chk.tenant_update);
    flags += $countones(u_budget.u_act_budget_chk.remembered_update);
    flags += $countones(u_budget.u_act_budget_chk.subch_mismatch);
    flags += $countones(u_budget.u_act_budget_chk.chan_mismatch);
    flags += $countones(u_budget.u_act_budget_chk.sum_range);
    flags += $countones(u_budget.u_act_budget_chk.rank_permit);
    flags += $countones(u_budget.u_act_budget_chk.rank_twice);
    flags += $countones(u_budget.u_act_budget_chk.act_unpermitted);
    flags += $countones(u_cas.u_cas_limit_chk.allow_range);
    flags += $countones(u_cas.u_cas_limit_chk.credit_range);
    flags += $countones(u_cas.u_cas_limit_chk.credit_saturated);
    flags += $countones(u_cas.u_cas_limit_chk.credit_update);
    flags += $countones(u_cas.u_cas_limit_chk.emer_update);
    flags += $countones(u_cas.u_cas_limit_chk.allow_mismatch);
    flags += $countones(u_cas.u_cas_limit_chk.not_transparent);
    flags += $countones(u_cas.u_cas_limit_chk.col_unpermitted);
    return flags;
  endfunction

  // CONFIGURATION
  task automatic set_defaults();
    cfg_if.cfg                = '0;
    cfg_if.cfg.bucket_len     = BUCKET_LEN_W'(4);
    cfg_if.cfg.min_share      = ACT_LIMIT_W'(1);
    cfg_if.cfg.emer_act_limit = ACT_LIMIT_W'(16);
    cfg_if.cfg.emer_rd_rate   = RATE_W'(64);
    cfg_if.cfg.emer_wr_rate   = RATE_W'(64);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      cfg_if.cfg.rd_depth[s] = DEPTH_W'(64);
      cfg_if.cfg.wr_depth[s] = DEPTH_W'(64);
      limit_if.subch_act_limit[s] = ACT_LIMIT_W'(2048);
      limit_if.rd_rate[s] = RATE_FULL;
      limit_if.wr_rate[s] = RATE_FULL;
      for (int r = 0; r < NUM_RANKS; r++) limit_if.rank_act_limit[s][r] = ACT_LIMIT_W'(1024);
    end
    limit_if.chan_act_limit = ACT_LIMIT_W'(4096);
    commit_pending = 1'b0;
    emergency = 1'b0;
  endtask

  function automatic cfg_t random_cfg();
    cfg_t next;
    next = cfg_if.cfg;
    next.bucket_len = BUCKET_LEN_W'(chance(80) ? 4 + below(13) : 4 + below(253));
    next.min_share = ACT_LIMIT_W'(chance(50) ? 1 + below(4) : 1 + below(16));
    next.emer_act_limit = ACT_LIMIT_W'(1 + below(24));
    next.emer_rd_rate = RATE_W'(chance(20) ? 512 : 1 + below(512));
    next.emer_wr_rate = RATE_W'(chance(20) ? 512 : 1 + below(512));
    for (int s = 0; s < NUM_SUBCH; s++) begin
      next.rd_depth[s] = DEPTH_W'(chance(70) ? 2 + below(8) : 2 + below(1022));
      next.wr_depth[s] = DEPTH_W'(chance(70) ? 2 + below(8) : 2 + below(1022));
    end
    return next;
  endfunction

  // CANDIDATES
  task automatic clear_cands();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        cand[s][c]  = lookahead ? ahead[s][c] : '{0, CLS_NONE, 0, 0, 0, 0, 0, 0};
        ahead[s][c] = '{0, CLS_NONE, 0, 0, 0, 0, 0, 0};
      end
    end
  endtask

  task automatic put_cand(int s, int c, cmd_class_e cls, int rank, bit exempt = 0, bit expired = 0,
                          int tenant = 0, int bank = 0, bit blocked = 0);
    cand[s][c] = '{1, cls, rank, exempt, expired, tenant, bank, blocked};
  endtask

  task automatic put_ahead(int s, int c, cmd_class_e cls, int rank, bit exempt = 0,
                           bit expired = 0, int tenant = 0, int bank = 0, bit blocked = 0);
    ahead[s][c] = '{1, cls, rank, exempt, expired, tenant, bank, blocked};
  endtask

  // Activates of the next offer, clipped to 2, as the tap counts them in C1
  task automatic show_demand();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int acts = 0;
      for (int c = 0; c < NUM_CAND; c++) begin
        if (lookahead ? (ahead[s][c].valid && ahead[s][c].cls == CLS_ACT) :
                        (cand[s][c].valid && cand[s][c].cls == CLS_ACT))
          acts++;
      end
      bus.demand[s] = (acts > 2) ? 2 : acts;
      cand_if.demand_act[s] = ALLOW_W'(bus.demand[s]);
    end
  endtask

  // GATE MODEL
  // Passes the first eligible candidates in order, two at most, with the permits in force.
  task automatic decide();
    issue_if.lane     = '0;
    issue_if.withheld = '0;
    issue_if.charged  = '0;
    issue_if.stalled  = '0;
    issue_if.offered  = '0;
    issue_if.credit_out = '0;
    issue_if.other_out = '0;
    issue_if.tenant_out = '0;
    issue_if.split_out = '0;
    issue_if.split_clear = '0;
    cand_if.cand = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int passes = 0;
      int acts = 0;
      int reads = 0;
      int writes = 0;
      bit rank_act[NUM_RANKS] = '{default: 0};
      bus.reads[s] = 0;
      bus.writes[s] = 0;
      bus.act_withheld[s] = 0;
      bus.split_withheld[s] = 0;
      bus.split_tenant[s] = 0;
      bus.split_rank[s] = 0;
      bus.split_bank[s] = 0;
      for (int c = 0; c < NUM_CAND; c++) begin
        cand_if.cand[s][c].valid = cand[s][c].valid;
        cand_if.cand[s][c].cls = cand[s][c].cls;
        cand_if.cand[s][c].rank = RANK_W'(cand[s][c].rank);
        cand_if.cand[s][c].tenant = TENANT_W'(cand[s][c].tenant);
        cand_if.cand[s][c].bg = BG_W'(cand[s][c].bank / BANKS_PER_BG);
        cand_if.cand[s][c].ba = BA_W'(cand[s][c].bank % BANKS_PER_BG);
        bus.cand_rank[s][c] = cand[s][c].rank;
        bus.cand_bank[s][c] = cand[s][c].bank;
        bus.split_clear[s][c] = 0;
      end
      for (int l = 0; l < NUM_PASS; l++) begin
        bus.act[s][l]  = 0;
        bus.rank[s][l] = 0;
      end
      for (int c = 0; c < NUM_CAND; c++) begin
        bit permit;
        bit exempt;
        bit forced;
        bit by_share;
        int r;
        int n;
        cmd_kind_e kind;
        if (!cand[s][c].valid || passes == NUM_PASS) continue;
        r = cand[s][c].rank;
        issue_if.offered[s][r] = 1'b1;
        by_share = 0;
        case (cand[s][c].cls)
          CLS_ACT: begin
            // TIMING and RAA leave-outs, which no headroom frees
            if (rank_act[r] || cand[s][c].blocked) begin
              issue_if.split_clear[s][c] = 1'b1;
              bus.split_clear[s][c] = 1;
              continue;
            end
            kind = KIND_ACT;
            n = acts + 1;
            by_share = budget_if.min_share_ok[s][r] && (!emergency || budget_if.emer_rank_ok[s][r]);
            permit = (budget_if.min_share_ok[s][r] ||
                      (budget_if.rank_ok[s][r] && int'(budget_if.subch_allow[s]) >= n &&
                       int'(budget_if.chan_allow[s]) >= n)) &&
                     (!emergency || budget_if.emer_rank_ok[s][r]);
            exempt = 0;
          end
          CLS_RD: begin
            kind = KIND_RD;
            n = reads + 1;
            permit = int'(cas_if.rd_allow[s]) >= n &&
                     (!emergency || int'(cas_if.emer_rd_allow[s]) >= n);
            exempt = cand[s][c].exempt;
          end
          CLS_WR: begin
            kind = KIND_WR;
            n = writes + 1;
            permit = int'(cas_if.wr_allow[s]) >= n &&
                     (!emergency || int'(cas_if.emer_wr_allow[s]) >= n);
            exempt = cand[s][c].exempt;
          end
          default: begin
            kind   = KIND_OTHER;
            permit = 1;
            exempt = 1;
          end
        endcase
        forced = !exempt && !permit && cand[s][c].expired;
        if (exempt || permit || forced) begin
          issue_if.lane[s][passes].valid = 1'b1;
          issue_if.lane[s][passes].cls = cand[s][c].cls;
          issue_if.lane[s][passes].rank = RANK_W'(r);
          issue_if.lane[s][passes].bg = BG_W'(below(NUM_BG));
          issue_if.lane[s][passes].ba = BA_W'(below(BANKS_PER_BG));
          issue_if.lane[s][passes].slot = SLOT_W'(below(NUM_SLOTS));
          issue_if.lane[s][passes].exempt = exempt;
          issue_if.lane[s][passes].forced = forced;
          issue_if.lane[s][passes].index = CAND_W'(c);
          if (kind != KIND_OTHER) issue_if.charged[s][r][kind] = 1'b1;
          if (forced) forced_passes++;
          case (kind)
            KIND_ACT: begin
              bus.act[s][passes] = 1;
              bus.rank[s][passes] = r;
              rank_act[r] = 1;
              acts++;
              acts_passed++;
              if (by_share && !(budget_if.rank_ok[s][r] && int'(budget_if.subch_allow[s]) >= n &&
                                int'(budget_if.chan_allow[s]) >= n)) begin
                min_share_passes++;
              end
            end
            KIND_RD: begin
              reads++;
              cols_passed++;
            end
            KIND_WR: begin
              writes++;
              cols_passed++;
            end
            default: ;
          endcase
          passes++;
        end else begin
          issue_if.withheld[s][r][kind] = 1'b1;
          issue_if.stalled[s][r] = 1'b1;
          if (kind == KIND_ACT) begin
            bus.act_withheld[s] = 1;
            acts_withheld++;
            // A withhold on the channel headroom alone, the only channel-wide one in this bench,
            // and a withhold that no headroom frees
            if (!budget_if.min_share_ok[s][r] && int'(budget_if.chan_allow[s]) < n &&
                budget_if.rank_ok[s][r] && int'(budget_if.subch_allow[s]) >= n &&
                (!emergency || budget_if.emer_rank_ok[s][r])) begin
              issue_if.split_out[s][c] = 1'b1;
              if (!bus.split_withheld[s]) begin
                bus.split_tenant[s] = cand[s][c].tenant;
                bus.split_rank[s]   = r;
                bus.split_bank[s]   = cand[s][c].bank;
              end
              bus.split_withheld[s] = 1;
            end
            if ((emergency && !budget_if.emer_rank_ok[s][r]) ||
                (!budget_if.min_share_ok[s][r] &&
                 (!budget_if.rank_ok[s][r] || int'(budget_if.subch_allow[s]) < n))) begin
              issue_if.split_clear[s][c] = 1'b1;
              bus.split_clear[s][c] = 1;
            end
          end else begin
            cols_withheld++;
          end
        end
      end
      bus.reads[s]  = reads;
      bus.writes[s] = writes;
    end
  endtask

  // COMPARE
  task automatic compare();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        checks += 3;
        if (budget_if.rank_ok[s][r] !== act_model.rank_ok[s][r])
          mismatch($sformatf("rank_ok[%0d][%0d]", s, r), act_model.rank_ok[s][r],
                   budget_if.rank_ok[s][r]);
        if (budget_if.min_share_ok[s][r] !== act_model.min_share_ok[s][r])
          mismatch($sformatf("min_share_ok[%0d][%0d]", s, r), act_model.min_share_ok[s][r],
                   budget_if.min_share_ok[s][r]);
        if (budget_if.emer_rank_ok[s][r] !== act_model.emer_rank_ok[s][r])
          mismatch($sformatf("emer_rank_ok[%0d][%0d]", s, r), act_model.emer_rank_ok[s][r],
                   budget_if.emer_rank_ok[s][r]);
      end
      checks += 2;
      if (tenant_if.reserve[s] !== act_model.flag[s])
        mismatch($sformatf("reserve[%0d]", s), act_model.flag[s], tenant_if.reserve[s]);
      if (act_model.flag[s] && int'(tenant_if.reserve_tenant[s]) != act_model.flag_tenant[s])
        mismatch($sformatf("reserve_tenant[%0d]", s), act_model.flag_tenant[s],
                 tenant_if.reserve_tenant[s]);
      checks += 2;
      if (act_model.flag[s] && int'(u_budget.u_split.flag_rank_q[s]) != act_model.flag_rank[s])
        mismatch($sformatf("flag rank[%0d]", s), act_model.flag_rank[s],
                 u_budget.u_split.flag_rank_q[s]);
      if (act_model.flag[s] && int'(u_budget.u_split.flag_bank_q[s]) != act_model.flag_bank[s])
        mismatch($sformatf("flag bank[%0d]", s), act_model.flag_bank[s],
                 u_budget.u_split.flag_bank_q[s]);
      checks += 6;
      if (int'(budget_if.subch_allow[s]) != act_model.subch_allow[s])
        mismatch($sformatf("subch_allow[%0d]", s), act_model.subch_allow[s],
                 budget_if.subch_allow[s]);
      if (int'(budget_if.chan_allow[s]) != act_model.chan_allow[s])
        mismatch($sformatf("chan_allow[%0d]", s), act_model.chan_allow[s], budget_if.chan_allow[s]);
      if (int'(cas_if.rd_allow[s]) != cas_model.allow[s][0])
        mismatch($sformatf("rd_allow[%0d]", s), cas_model.allow[s][0], cas_if.rd_allow[s]);
      if (int'(cas_if.wr_allow[s]) != cas_model.allow[s][1])
        mismatch($sformatf("wr_allow[%0d]", s), cas_model.allow[s][1], cas_if.wr_allow[s]);
      if (int'(cas_if.emer_rd_allow[s]) != cas_model.allow[s][2])
        mismatch($sformatf("emer_rd_allow[%0d]", s), cas_model.allow[s][2],
                 cas_if.emer_rd_allow[s]);
      if (int'(cas_if.emer_wr_allow[s]) != cas_model.allow[s][3])
        mismatch($sformatf("emer_wr_allow[%0d]", s), cas_model.allow[s][3],
                 cas_if.emer_wr_allow[s]);
    end
  endtask

  // CYCLE
  // Inputs are driven after the falling edge. The outputs in force are compared, the models take
  // the cycle's bus, and the rising edge closes it.
  task automatic tick();
    bit in_reset;
    int rank_limit[NUM_SUBCH][NUM_RANKS];
    int subch_limit[NUM_SUBCH];
    int rd_rate[NUM_SUBCH];
    int wr_rate[NUM_SUBCH];
    int rd_depth[NUM_SUBCH];
    int wr_depth[NUM_SUBCH];

    drive_timebase();
    show_demand();
    decide();
    #1;
    in_reset = !rst_n;
    score_cycle();

    if (in_reset) begin
      act_model.reset();
      cas_model.reset();
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        subch_limit[s] = int'(limit_if.subch_act_limit[s]);
        rd_rate[s] = int'(limit_if.rd_rate[s]);
        wr_rate[s] = int'(limit_if.wr_rate[s]);
        rd_depth[s] = int'(cfg_if.cfg.rd_depth[s]);
        wr_depth[s] = int'(cfg_if.cfg.wr_depth[s]);
        for (int r = 0; r < NUM_RANKS; r++) rank_limit[s][r] = int'(limit_if.rank_act_limit[s][r]);
      end
      act_model.step(bus, cfg_if.bucket_end, rank_limit, subch_limit, int'(limit_if.chan_act_limit),
                     int'(cfg_if.cfg.min_share), int'(cfg_if.cfg.emer_act_limit));
      checks++;
      last_priority = int'(tenant_if.split_priority);
      if (int'(tenant_if.split_priority) !== act_model.priority_subch)
        mismatch("split_priority", act_model.priority_subch, tenant_if.split_priority);
      cas_model.step(bus, rd_rate, wr_rate, rd_depth, wr_depth, int'(cfg_if.cfg.emer_rd_rate),
                     int'(cfg_if.cfg.emer_wr_rate), emergency);
      if (bus.act_withheld[0] && bus.act_withheld[1]) split_contested++;
      headroom_seen[(act_model.headroom>4)?4 : act_model.headroom]++;
      if (act_model.flag[0] && act_model.flag[1] &&
          act_model.flag_since[0] != act_model.flag_since[1]) begin
        older_seen++;
      end
    end

    @(negedge clk);
    advance_timebase(in_reset);
    clear_cands();
  endtask

  // RESET
  // Reset cycles carry traffic on the bus, which the reset must override.
  task automatic reset_block(int cycles);
    rst_n = 1'b0;
    resets++;
    repeat (cycles) begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        put_cand(s, 0, CLS_ACT, below(NUM_RANKS), 0, 1);
        put_cand(s, 1, CLS_RD, below(NUM_RANKS), 1, 0);
      end
      tick();
    end
    rst_n = 1'b1;
  endtask

  // DIRECTED: WINDOW ROLL-OVER
  // Three activates in bucket 1 close a limit of 3 until bucket 1 drops at the end of bucket 16.
  task automatic case_rollover();
    set_defaults();
    limit_if.rank_act_limit[0][0] = ACT_LIMIT_W'(3);
    reset_block(2);
    run_to(1, 0);
    for (int i = 0; i < 3; i++) begin
      put_cand(0, 0, CLS_ACT, 0, 0, 1);
      tick();
    end
    expect_value("rollover: rank_ok after three", budget_if.rank_ok[0][0], 0);
    run_to(16, 3);
    expect_value("rollover: rank_ok in the last cycle of bucket 16", budget_if.rank_ok[0][0], 0);
    tick();
    expect_value("rollover: rank_ok in the first cycle of bucket 17", budget_if.rank_ok[0][0], 1);
  endtask

  // DIRECTED: LIMIT LOWERED TO 1 MID-WINDOW
  task automatic case_limit_one();
    set_defaults();
    cfg_if.cfg.bucket_len = BUCKET_LEN_W'(8);
    reset_block(3);
    run_to(2, 1);
    for (int i = 0; i < 5; i++) begin
      put_cand(1, 0, CLS_ACT, 2, 0, 1);
      tick();
    end
    run_to(5, 4);
    expect_value("limit one: rank_ok before", budget_if.rank_ok[1][2], 1);
    expect_value("limit one: subch_allow before", budget_if.subch_allow[1], 2);
    limit_if.rank_act_limit[1][2] = ACT_LIMIT_W'(1);
    limit_if.subch_act_limit[1]   = ACT_LIMIT_W'(1);
    tick();
    expect_value("limit one: rank_ok after", budget_if.rank_ok[1][2], 0);
    expect_value("limit one: subch_allow after", budget_if.subch_allow[1], 0);
    run_to(17, 7);
    expect_value("limit one: rank_ok before the drop", budget_if.rank_ok[1][2], 0);
    tick();
    expect_value("limit one: rank_ok after the drop", budget_if.rank_ok[1][2], 1);
    expect_value("limit one: subch_allow after the drop", budget_if.subch_allow[1], 1);
    set_defaults();
  endtask

  // DIRECTED: LAST UNIT OF CHANNEL HEADROOM
  // The window is kept at the channel limit, and every bucket end frees one unit. Subchannel 0
  // asks every cycle and subchannel 1 replays every 4 cycles, at each of the four phases of the
  // bucket, and the tap shows each offer's demand a cycle ahead. We count the replays of
  // subchannel 1 that pass, and the ones lost while subchannel 0 passed on a unit. At least a
  // quarter must pass, and no two in a row may be lost. A withheld replay sets the flag of
  // subchannel 1, so the next freed unit waits for the replay even in the cycles in which C1 shows
  // no activate of subchannel 1.
  task automatic case_split_replay(int phase);
    int b_offers;
    int b_passes;
    int b_contests;
    int b_wins;
    int a_passes;
    int lost_run;
    int worst_run;
    bit a_had_unit;
    set_defaults();
    reset_block(2);
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      run_to(b, 1);
      put_cand(b % 2, 0, CLS_ACT, 0, 0, 1);
      tick();
    end
    run_to(NUM_BUCKETS, 0);
    limit_if.chan_act_limit = ACT_LIMIT_W'(NUM_BUCKETS - 1);
    b_offers = 0;
    b_passes = 0;
    b_contests = 0;
    b_wins = 0;
    a_passes = 0;
    lost_run = 0;
    worst_run = 0;
    lookahead = 1'b1;
    put_cand(0, 0, CLS_ACT, 0);
    if (phase == 0) put_cand(1, 0, CLS_ACT, 0);
    for (int i = 0; i < 60 * 4; i++) begin
      put_ahead(0, 0, CLS_ACT, 0);
      if ((i + 1) % 4 == phase) put_ahead(1, 0, CLS_ACT, 0);
      a_had_unit = budget_if.chan_allow[0] != '0;
      if (i % 4 == phase && i >= 8 && budget_if.chan_allow != '0) begin
        b_contests++;
        if (budget_if.chan_allow[1] != '0) b_wins++;
      end
      tick();
      if (issue_if.lane[0][0].valid) a_passes++;
      if (i % 4 == phase && i >= 8) begin
        b_offers++;
        if (issue_if.lane[1][0].valid) begin
          b_passes++;
          lost_run = 0;
        end else if (issue_if.lane[0][0].valid && a_had_unit) begin
          lost_run++;
          if (lost_run > worst_run) worst_run = lost_run;
        end
      end
    end
    lookahead = 1'b0;
    clear_cands();
    $display("split replay phase %0d: subchannel 1 passed %0d of %0d, subchannel 0 passed %0d",
             phase, b_passes, b_offers, a_passes);
    $display("split replay phase %0d: subchannel 1 won %0d of %0d contests", phase, b_wins,
             b_contests);
    expect_value($sformatf("split replay phase %0d: losses in a row at most 1", phase),
                 (worst_run <= 1) ? 1 : 0, 1);
    expect_value($sformatf("split replay phase %0d: a quarter of the replays pass", phase),
                 (4 * b_passes >= b_offers) ? 1 : 0, 1);
    expect_value($sformatf("split replay phase %0d: a quarter of the contests won", phase),
                 (4 * b_wins >= b_contests) ? 1 : 0, 1);
    // At phase 0 every replay follows a bucket end, so it finds the freed unit
    if (phase == 0) begin
      expect_value("split replay phase 0: replays contest", (2 * b_contests >= b_offers) ? 1 : 0, 1);
    end
    expect_value($sformatf("split replay phase %0d: subchannel 0 served", phase),
                 (a_passes > 0) ? 1 : 0, 1);
  endtask

  // DIRECTED: RESERVATION OF A WITHHELD SUBCHANNEL
  // Both rank 0s are over MIN_SHARE 1 and the channel is at its limit. Two activates of
  // subchannel 1 (tenants NUM_TENANTS-1 and 1, in that order) are withheld on the split, so its
  // flag rises with the first tenant. A second withhold of tenant 1 keeps it. The limit then
  // frees one unit while C1 shows an activate of subchannel 0 only: the reservation counts a
  // demand of 1 for subchannel 1, which holds the priority, so the unit is kept for its replay.
  task automatic case_reserve();
    int last;
    last = NUM_TENANTS - 1;
    set_defaults();
    reset_block(2);
    quiet(2);
    lookahead = 1'b1;
    put_ahead(0, 0, CLS_ACT, 0);
    put_ahead(1, 0, CLS_ACT, 0);
    tick();
    tick();
    limit_if.chan_act_limit = ACT_LIMIT_W'(2);
    tick();
    expect_value("reserve: channel closed", int'(budget_if.chan_allow[0]) +
                 int'(budget_if.chan_allow[1]), 0);

    // Withholds that set the flag of subchannel 1
    put_ahead(1, 1, CLS_ACT, 0, 0, 0, last);
    put_ahead(1, 3, CLS_ACT, 0, 0, 0, 1);
    tick();
    tick();
    expect_value("reserve: both withheld on the split", issue_if.split_out[1], 4'b1010);
    expect_value("reserve: flag of subchannel 1", tenant_if.reserve[1], 1);
    expect_value("reserve: flag of subchannel 0", tenant_if.reserve[0], 0);
    expect_value("reserve: first tenant in offer order", tenant_if.reserve_tenant[1], last);

    // One unit freed, C1 shows subchannel 0 only, and subchannel 1 is withheld again
    limit_if.chan_act_limit = ACT_LIMIT_W'(3);
    put_cand(1, 0, CLS_ACT, 0, 0, 0, 1);
    put_ahead(0, 0, CLS_ACT, 0);
    tick();
    expect_value("reserve: withheld again", issue_if.split_out[1], 4'b0001);
    expect_value("reserve: tenant kept", tenant_if.reserve_tenant[1], last);
    expect_value("reserve: priority", last_priority, 1);
    expect_value("reserve: chan_allow[0]", budget_if.chan_allow[0], 0);
    expect_value("reserve: chan_allow[1]", budget_if.chan_allow[1], 1);

    // Subchannel 0 is withheld and flags too, and the replay of subchannel 1 passes
    put_ahead(1, 0, CLS_ACT, 0, 0, 0, 1);
    tick();
    expect_value("reserve: subchannel 0 withheld", issue_if.lane[0][0].valid, 0);
    expect_value("reserve: flag of subchannel 0 after", tenant_if.reserve[0], 1);
    expect_value("reserve: unit still kept", budget_if.chan_allow[1], 1);
    tick();
    expect_value("reserve: replay passed", issue_if.lane[1][0].valid, 1);
    expect_value("reserve: flag cleared by the pass", tenant_if.reserve[1], 0);
    lookahead = 1'b0;
    clear_cands();
  endtask

  // DIRECTED: RELEASE OF THE REMEMBERED ACTIVATE
  // Every rank of subchannel 1 is over MIN_SHARE 1 and the channel is at its limit. A withhold of
  // rank 2 bank 5 sets the flag. A RAA leave-out of another bank keeps it and one of bank 5
  // clears it. Set again, it is taken over by a withhold of rank 3 bank 1 in the cycle its own
  // activate is left out, and a rank budget leave-out of that activate then clears it.
  task automatic case_release();
    set_defaults();
    reset_block(2);
    quiet(2);
    for (int r = 0; r < NUM_RANKS; r++) begin
      put_cand(1, 0, CLS_ACT, r, 0, 0, 0, r);
      tick();
    end
    limit_if.chan_act_limit = ACT_LIMIT_W'(NUM_RANKS);
    tick();
    expect_value("release: channel closed", int'(budget_if.chan_allow[1]), 0);

    put_cand(1, 1, CLS_ACT, 2, 0, 0, 3, 5);
    tick();
    expect_value("release: withheld on the split", issue_if.split_out[1], 4'b0010);
    expect_value("release: flag set", tenant_if.reserve[1], 1);
    expect_value("release: rank remembered", u_budget.u_split.flag_rank_q[1], 2);
    expect_value("release: bank remembered", u_budget.u_split.flag_bank_q[1], 5);

    put_cand(1, 0, CLS_ACT, 2, 0, 0, 3, 6, 1);
    tick();
    expect_value("release: other bank left out", issue_if.split_clear[1], 4'b0001);
    expect_value("release: flag kept", tenant_if.reserve[1], 1);

    put_cand(1, 0, CLS_ACT, 2, 0, 0, 3, 5, 1);
    tick();
    expect_value("release: remembered bank left out", issue_if.split_clear[1], 4'b0001);
    expect_value("release: flag cleared", tenant_if.reserve[1], 0);

    put_cand(1, 1, CLS_ACT, 2, 0, 0, 3, 5);
    tick();
    expect_value("release: flag set again", tenant_if.reserve[1], 1);
    put_cand(1, 0, CLS_ACT, 2, 0, 0, 3, 5, 1);
    put_cand(1, 2, CLS_ACT, 3, 0, 0, 4, 1);
    tick();
    expect_value("release: taken over", issue_if.split_out[1], 4'b0100);
    expect_value("release: flag kept by the withhold", tenant_if.reserve[1], 1);
    expect_value("release: new rank", u_budget.u_split.flag_rank_q[1], 3);
    expect_value("release: new bank", u_budget.u_split.flag_bank_q[1], 1);
    expect_value("release: new tenant", tenant_if.reserve_tenant[1], 4);

    limit_if.rank_act_limit[1][3] = ACT_LIMIT_W'(1);
    tick();
    expect_value("release: flag held over an empty offer", tenant_if.reserve[1], 1);
    put_cand(1, 0, CLS_ACT, 3, 0, 0, 4, 1);
    tick();
    expect_value("release: rank budget leave-out", issue_if.split_clear[1], 4'b0001);
    expect_value("release: no split withhold", issue_if.split_out[1], 4'b0000);
    expect_value("release: flag cleared by the rank budget", tenant_if.reserve[1], 0);
    clear_cands();
  endtask

  // DIRECTED: DEMAND ON ONE SUBCHANNEL (T4)
  // One activate on each of ranks 0 and 1 of subchannel 0 puts both over MIN_SHARE 1, and a
  // channel limit of 4 leaves a headroom of 2. Both activates of the next offer are on subchannel
  // 0 and both pass in one cycle, whatever the priority. The fixed split of 1 and 1 withheld one.
  task automatic case_split_one_side(int lead);
    int passes;
    int withheld_before;
    set_defaults();
    reset_block(2);
    quiet(2);
    put_cand(0, 0, CLS_ACT, 0);
    put_cand(0, 1, CLS_ACT, 1);
    tick();
    limit_if.chan_act_limit = ACT_LIMIT_W'(4);
    // With no flag the priority alternates, so the offer is shown in a cycle of the wanted parity
    if (act_model.cycle % 2 != lead) quiet(1);
    lookahead = 1'b1;
    put_ahead(0, 0, CLS_ACT, 0);
    put_ahead(0, 1, CLS_ACT, 1);
    tick();
    expect_value($sformatf("one side, priority %0d: priority", lead), last_priority, lead);
    expect_value($sformatf("one side, priority %0d: chan_allow[0]", lead), budget_if.chan_allow[0],
                 2);
    expect_value($sformatf("one side, priority %0d: chan_allow[1]", lead), budget_if.chan_allow[1],
                 0);
    withheld_before = int'(acts_withheld);
    tick();
    lookahead = 1'b0;
    passes = int'(issue_if.lane[0][0].valid) + int'(issue_if.lane[0][1].valid);
    expect_value($sformatf("one side, priority %0d: activates passed together", lead), passes, 2);
    expect_value($sformatf("one side, priority %0d: withheld", lead),
                 int'(acts_withheld) - withheld_before, 0);
    clear_cands();
  endtask

  // DIRECTED: DEMAND THE HEADROOM COVERS
  // A headroom of 3 with the priority on subchannel 1 and a demand of 2 and 1: the fixed split
  // gave subchannel 0 one unit, and the demand rule gives each its demand.
  task automatic case_split_covered();
    set_defaults();
    reset_block(2);
    quiet(2);
    for (int r = 0; r < NUM_RANKS; r++) begin
      put_cand(0, 0, CLS_ACT, r);
      put_cand(1, 0, CLS_ACT, r);
      tick();
    end
    limit_if.chan_act_limit = ACT_LIMIT_W'(2 * NUM_RANKS + 3);
    if (act_model.cycle % 2 != 1) quiet(1);
    lookahead = 1'b1;
    put_ahead(0, 0, CLS_ACT, 0);
    put_ahead(0, 2, CLS_ACT, 1);
    put_ahead(1, 1, CLS_ACT, 2);
    tick();
    expect_value("covered: priority", last_priority, 1);
    expect_value("covered: chan_allow[0]", budget_if.chan_allow[0], 2);
    expect_value("covered: chan_allow[1]", budget_if.chan_allow[1], 1);
    tick();
    lookahead = 1'b0;
    expect_value("covered: subchannel 0 passed", int'(issue_if.lane[0][0].valid) +
                 int'(issue_if.lane[0][1].valid), 2);
    expect_value("covered: subchannel 1 passed", int'(issue_if.lane[1][0].valid), 1);
    expect_value("covered: headroom used up", int'(budget_if.chan_allow[0]) +
                 int'(budget_if.chan_allow[1]), 0);
    clear_cands();
  endtask

  // DIRECTED: MINIMUM SHARE WITH NO HEADROOM
  task automatic case_min_share();
    int passes;
    set_defaults();
    cfg_if.cfg.bucket_len = BUCKET_LEN_W'(256);
    cfg_if.cfg.min_share = ACT_LIMIT_W'(4);
    limit_if.chan_act_limit = ACT_LIMIT_W'(1);
    limit_if.subch_act_limit[1] = ACT_LIMIT_W'(1);
    reset_block(2);
    quiet(2);
    put_cand(0, 0, CLS_ACT, 3, 0, 1);
    tick();
    passes = 0;
    for (int i = 0; i < 20; i++) begin
      expect_value("min share: chan_allow", budget_if.chan_allow[1], 0);
      put_cand(1, 0, CLS_ACT, 1);
      tick();
      if (issue_if.lane[1][0].valid) passes++;
    end
    expect_value("min share: activates passed", passes, 4);
    expect_value("min share: min_share_ok at the end", budget_if.min_share_ok[1][1], 0);
  endtask

  // DIRECTED: EMERGENCY PERMITS
  task automatic case_emergency();
    int acts;
    int reads;
    int writes;
    set_defaults();
    cfg_if.cfg.bucket_len = BUCKET_LEN_W'(256);
    cfg_if.cfg.emer_act_limit = ACT_LIMIT_W'(3);
    cfg_if.cfg.rd_depth[1] = DEPTH_W'(2);
    cfg_if.cfg.wr_depth[1] = DEPTH_W'(2);
    reset_block(2);
    quiet(2);
    emergency = 1'b1;
    acts = 0;
    reads = 0;
    writes = 0;
    for (int i = 0; i < 400; i++) begin
      put_cand(0, 0, CLS_ACT, 2);
      put_cand(1, 0, CLS_RD, 0);
      put_cand(1, 1, CLS_RD, 1);
      tick();
      if (issue_if.lane[0][0].valid) acts++;
      reads += int'(issue_if.lane[1][0].valid) + int'(issue_if.lane[1][1].valid);
    end
    expect_value("emergency: activates under EMER_ACT_LIMIT 3", acts, 3);
    // A full credit of 2 commands and then 64/256 of a read per cycle
    expect_value("emergency: reads within 2 of 102", (reads >= 100 && reads <= 104) ? 1 : 0, 1);
    $display("emergency: %0d reads in 400 cycles at EMER_COL_RATE 64", reads);
    emergency = 1'b0;
    for (int i = 0; i < 100; i++) begin
      put_cand(1, 0, CLS_WR, 0);
      put_cand(1, 1, CLS_WR, 1);
      tick();
      writes += int'(issue_if.lane[1][0].valid) + int'(issue_if.lane[1][1].valid);
    end
    expect_value("emergency off: writes at full rate", writes, 200);
    expect_value("emergency off: emer_wr_allow after the writes", cas_if.emer_wr_allow[1], 0);
  endtask

  // DIRECTED: CREDIT DEBT
  // The credit is at its cap of 512 when 100 cycles of two exempt reads at rate 1 take it to
  // 512 - 100 * 511 = -50588. The whole debt is repaid, so the first read is permitted after
  // 50844 more updates, where a floor at minus the depth would have permitted it after 767.
  task automatic case_credit_debt();
    set_defaults();
    cfg_if.cfg.rd_depth[0] = DEPTH_W'(2);
    limit_if.rd_rate[0] = RATE_W'(1);
    reset_block(2);
    quiet(2);
    expect_value("credit debt: full before the reads", cas_if.rd_allow[0], 2);
    for (int i = 0; i < 100; i++) begin
      put_cand(0, 0, CLS_RD, 0, 1);
      put_cand(0, 1, CLS_RD, 1, 1);
      tick();
    end
    for (int i = 0; i < 767; i++) tick();
    expect_value("credit debt: rd_allow 767 cycles after", cas_if.rd_allow[0], 0);
    for (int i = 767; i < 50843; i++) tick();
    expect_value("credit debt: rd_allow 50843 cycles after", cas_if.rd_allow[0], 0);
    tick();
    expect_value("credit debt: rd_allow 50844 cycles after", cas_if.rd_allow[0], 1);
  endtask

  // DIRECTED: SATURATION
  // At rate 0 two exempt reads a cycle add 512 of debt per cycle, so the credit reaches -2^23
  // after 16385 cycles and the checker flags it. The flags are counted here and taken off the
  // run's checker count, since the case exists to provoke them.
  task automatic case_credit_saturation();
    int fires_before;
    int flagged;
    set_defaults();
    cfg_if.cfg.rd_depth[0] = DEPTH_W'(2);
    limit_if.rd_rate[0] = RATE_W'(0);
    reset_block(2);
    quiet(2);
    fires_before = checker_fires;
    for (int i = 0; i < 16400; i++) begin
      put_cand(0, 0, CLS_RD, 0, 1);
      put_cand(0, 1, CLS_RD, 1, 1);
      tick();
    end
    expect_value("saturation: rd_allow", cas_if.rd_allow[0], 0);
    // The reset clears the saturated credit, and its first cycle still shows it to the checker
    reset_block(2);
    flagged = checker_fires - fires_before;
    checker_fires = fires_before;
    expect_value("saturation: flagged by the checker", (flagged > 0) ? 1 : 0, 1);
    expect_value("saturation: model reached the limit", (cas_model.saturated_hits > 0) ? 1 : 0, 1);
    cas_model.saturated_hits = 0;
  endtask

  // DIRECTED: EMERGENCY CREDIT OUTSIDE EMERGENCY
  // Reads at full rate charge the emergency read credit 448 more than its refill of 64 each cycle.
  // Outside emergency it holds at 64 - 2 * 256 = -448 instead of reaching -2^23 after 18,726
  // cycles. At the rise it needs 11 refills to reach 256, so the reads are withheld in the first
  // 11 cycles of emergency and pass from the 12th.
  task automatic case_emer_floor();
    int withheld;
    set_defaults();
    cfg_if.cfg.rd_depth[0] = DEPTH_W'(2);
    reset_block(2);
    quiet(2);
    for (int i = 0; i < 20_000; i++) begin
      put_cand(0, 0, CLS_RD, 0);
      put_cand(0, 1, CLS_RD, 1);
      tick();
    end
    expect_value("emergency floor: reads passed in the last cycle",
                 int'(issue_if.lane[0][0].valid) + int'(issue_if.lane[0][1].valid), 2);
    expect_value("emergency floor: emergency read credit", int'(u_cas.emer_rd_credit[0]), -448);
    expect_value("emergency floor: emer_rd_allow", cas_if.emer_rd_allow[0], 0);
    emergency = 1'b1;
    withheld  = 0;
    for (int i = 0; i < 40; i++) begin
      put_cand(0, 0, CLS_RD, 0);
      tick();
      if (issue_if.lane[0][0].valid) break;
      withheld++;
    end
    expect_value("emergency rise: cycles withheld", withheld, 11);
    emergency = 1'b0;
  endtask

  // DIRECTED: EMERGENCY CREDIT DEBT
  // In emergency 100 cycles of two exempt reads take the emergency read credit from 512 to
  // 512 - 100 * 448 = -44288, which is kept and repaid in 696 refills of 64. A second such debt
  // of -44544 comes down to -448 in the first update outside emergency, and 11 refills repay it.
  task automatic case_emer_debt();
    set_defaults();
    cfg_if.cfg.rd_depth[0] = DEPTH_W'(2);
    reset_block(2);
    quiet(2);
    emergency = 1'b1;
    expect_value("emergency debt: full before the reads", cas_if.emer_rd_allow[0], 2);
    for (int i = 0; i < 100; i++) begin
      put_cand(0, 0, CLS_RD, 0, 1);
      put_cand(0, 1, CLS_RD, 1, 1);
      tick();
    end
    expect_value("emergency debt: emergency read credit", int'(u_cas.emer_rd_credit[0]), -44288);
    quiet(695);
    expect_value("emergency debt: emer_rd_allow 695 cycles after", cas_if.emer_rd_allow[0], 0);
    tick();
    expect_value("emergency debt: emer_rd_allow 696 cycles after", cas_if.emer_rd_allow[0], 1);
    for (int i = 0; i < 100; i++) begin
      put_cand(0, 0, CLS_RD, 0, 1);
      put_cand(0, 1, CLS_RD, 1, 1);
      tick();
    end
    emergency = 1'b0;
    tick();
    expect_value("emergency fall: emergency read credit", int'(u_cas.emer_rd_credit[0]), -448);
    emergency = 1'b1;
    quiet(10);
    expect_value("emergency fall: emer_rd_allow 10 cycles after", cas_if.emer_rd_allow[0], 0);
    tick();
    expect_value("emergency fall: emer_rd_allow 11 cycles after", cas_if.emer_rd_allow[0], 1);
    emergency = 1'b0;
  endtask

  // DIRECTED: FULL RATE IS TRANSPARENT
  task automatic case_transparent();
    cfg_t next;
    set_defaults();
    reset_block(2);
    for (int i = 0; i < 4000; i++) begin
      if (i % 300 == 0) begin
        next = cfg_if.cfg;
        for (int s = 0; s < NUM_SUBCH; s++) begin
          next.rd_depth[s] = DEPTH_W'(chance(50) ? 2 : 2 + below(1022));
          next.wr_depth[s] = DEPTH_W'(chance(50) ? 2 : 2 + below(1022));
        end
        request_commit(next);
      end
      if (i > 2) begin
        for (int s = 0; s < NUM_SUBCH; s++) begin
          expect_value("transparent: rd_allow", cas_if.rd_allow[s], 2);
          expect_value("transparent: wr_allow", cas_if.wr_allow[s], 2);
        end
      end
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int c = 0; c < NUM_CAND; c++) begin
          put_cand(s, c, chance(50) ? CLS_RD : CLS_WR, below(NUM_RANKS), chance(20));
        end
      end
      tick();
    end
  endtask

  // RANDOM TRAFFIC
  int act_weight;
  int rd_weight;
  int wr_weight;
  int exempt_percent;
  int expired_percent;
  int rank_span;
  int bank_span;
  int blocked_percent;
  int replay_percent;  // an activate to the bank a flag remembers
  int load_percent;

  task automatic random_limits(bit tight);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        limit_if.rank_act_limit[s][r] = ACT_LIMIT_W'(tight ? 1 + below(40) : 1 + below(2000));
      end
      limit_if.subch_act_limit[s] = ACT_LIMIT_W'(tight ? 1 + below(80) : 1 + below(4000));
      limit_if.rd_rate[s] = RATE_W'(chance(20) ? 512 : below(513));
      limit_if.wr_rate[s] = RATE_W'(chance(20) ? 512 : below(513));
    end
    limit_if.chan_act_limit = ACT_LIMIT_W'(tight ? 1 + below(120) : 1 + below(8000));
  endtask

  task automatic random_phase(bit debt);
    bit tight;
    tight = chance(70);
    random_limits(tight);
    act_weight      = 1 + below(6);
    rd_weight       = below(4);
    wr_weight       = below(4);
    exempt_percent  = chance(30) ? 0 : below(30);
    expired_percent = chance(50) ? 0 : below(10);
    rank_span       = chance(30) ? 1 + below(2) : NUM_RANKS;
    bank_span       = chance(50) ? 1 + below(3) : NUM_BANKS;
    blocked_percent = chance(50) ? 0 : below(20);
    replay_percent  = chance(30) ? 0 : below(40);
    load_percent    = 30 + below(71);
    emergency       = chance(25);
    if (chance(50)) request_commit(random_cfg());

    // Exempt reads and writes against low rates and shallow buckets drive the credits into debt
    if (debt) begin
      cfg_t next;
      next = random_cfg();
      for (int s = 0; s < NUM_SUBCH; s++) begin
        next.rd_depth[s] = DEPTH_W'(2 + below(8));
        next.wr_depth[s] = DEPTH_W'(2 + below(8));
      end
      request_commit(next);
      load_percent   = 80;
      act_weight     = 1;
      exempt_percent = 60 + below(40);
      rd_weight      = 2 + below(3);
      wr_weight      = 2 + below(3);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        limit_if.rd_rate[s] = RATE_W'(below(33));
        limit_if.wr_rate[s] = RATE_W'(below(33));
      end
    end
  endtask

  task automatic random_cycle();
    // Limits move between commits, as the ramp and the loops move them
    if (chance(1)) begin
      int s = below(NUM_SUBCH);
      int r = below(NUM_RANKS);
      case (below(
          5
      ))
        0: limit_if.rank_act_limit[s][r] = ACT_LIMIT_W'(chance(30) ? 1 : 1 + below(60));
        1: limit_if.subch_act_limit[s] = ACT_LIMIT_W'(chance(30) ? 1 : 1 + below(100));
        2: limit_if.chan_act_limit = ACT_LIMIT_W'(chance(30) ? 1 : 1 + below(150));
        3: limit_if.rd_rate[s] = RATE_W'(below(513));
        default: limit_if.wr_rate[s] = RATE_W'(below(513));
      endcase
    end
    if (chance(1)) emergency = !emergency;

    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        int pick;
        cmd_class_e cls;
        if (!chance(load_percent)) continue;
        pick = below(act_weight + rd_weight + wr_weight + 1);
        if (pick < act_weight) cls = CLS_ACT;
        else if (pick < act_weight + rd_weight) cls = CLS_RD;
        else if (pick < act_weight + rd_weight + wr_weight) cls = CLS_WR;
        else cls = CLS_PRE_PB;
        put_ahead(s, c, cls, below(rank_span), chance(exempt_percent), chance(expired_percent),
                  below(NUM_TENANTS), below(bank_span), chance(blocked_percent));
      end
      if (act_model.flag[s] && chance(replay_percent)) begin
        put_ahead(s, below(NUM_CAND), CLS_ACT, act_model.flag_rank[s], 0, chance(expired_percent),
                  act_model.flag_tenant[s], act_model.flag_bank[s], chance(blocked_percent + 10));
      end
    end
    tick();
  endtask

  task automatic random_run(int cycles);
    int phase_left;
    phase_left = 0;
    lookahead  = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (phase_left == 0) begin
        random_phase(i == 0 || chance(20));
        phase_left = 200 + below(1500);
      end
      phase_left--;
      if (chance(1) && below(20) == 0) reset_block(1 + below(4));
      else random_cycle();
    end
    lookahead = 1'b0;
  endtask

  // Every random run must reach each headroom of the split, an older flag and a debt deeper than the
  // depth, and no credit may saturate
  task automatic check_reach();
    for (int h = 0; h < 5; h++) begin
      expect_value($sformatf("random run reached headroom %0d", h), (headroom_seen[h] > 0) ? 1 : 0,
                   1);
    end
    expect_value("random run reached an older flag", (older_seen > 0) ? 1 : 0, 1);
    expect_value("random run raised a demand by a reservation",
                 (act_model.reserve_raises > 0) ? 1 : 0, 1);
    expect_value("random run released a flag by a leave-out of its activate",
                 (act_model.releases > 0) ? 1 : 0, 1);
    expect_value("random run kept a flag by another withhold at such a leave-out",
                 (act_model.rearms > 0) ? 1 : 0, 1);
    expect_value("random run kept a flag through a leave-out of another activate",
                 (act_model.misses > 0) ? 1 : 0, 1);
    expect_value("random run reached a debt below minus the depth",
                 (cas_model.deep_hits > 0) ? 1 : 0, 1);
    expect_value("random run saturated no credit", cas_model.saturated_hits, 0);
    expect_value("random run kept an emergency debt below minus the depth",
                 (cas_model.emer_deep_hits > 0) ? 1 : 0, 1);
    expect_value("random run met the emergency floor outside emergency",
                 (cas_model.emer_floor_hits > 0) ? 1 : 0, 1);
  endtask

  // SUMMARY
  task automatic finish_run();
    report_verdict("tb_budget", $sformatf(
                   " acts=%0d/%0d withheld cols=%0d/%0d withheld forced=%0d share=%0d split=%0d",
                   acts_passed,
                   acts_withheld,
                   cols_passed,
                   cols_withheld,
                   forced_passes,
                   min_share_passes,
                   split_contested
                   ));
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    act_model         = new();
    cas_model         = new();
    cycle             = 0;
    started           = 1'b0;
    checks            = 0;
    mismatches        = 0;
    checker_fires     = 0;
    tb_errors         = 0;
    acts_passed       = 0;
    acts_withheld     = 0;
    cols_passed       = 0;
    cols_withheld     = 0;
    forced_passes     = 0;
    min_share_passes  = 0;
    split_contested   = 0;
    resets            = 0;
    commits           = 0;
    lookahead         = 1'b0;

    timebase_at_rest();
    issue_if.outcome  = '{default: OUT_NONE};
    set_defaults();
    clear_cands();
    rst_n = 1'b0;
    @(negedge clk);

    case_rollover();
    case_limit_one();
    for (int phase = 0; phase < 4; phase++) case_split_replay(phase);
    case_reserve();
    case_release();
    case_split_one_side(0);
    case_split_one_side(1);
    case_split_covered();
    case_min_share();
    case_emergency();
    case_credit_debt();
    case_credit_saturation();
    case_emer_floor();
    case_emer_debt();
    case_transparent();
    set_defaults();
    reset_block(2);
    headroom_seen = '{default: 0};
    older_seen = 0;
    act_model.reserve_raises = 0;
    act_model.releases = 0;
    act_model.rearms = 0;
    act_model.misses = 0;
    cas_model.deep_hits = 0;
    cas_model.emer_deep_hits = 0;
    cas_model.emer_floor_hits = 0;
    random_run(RANDOM_CYCLES);
    check_reach();
    $display("headroom 0..4: %0d %0d %0d %0d %0d, older flag %0d, deep debt %0d %0d emergency",
             headroom_seen[0], headroom_seen[1], headroom_seen[2], headroom_seen[3],
             headroom_seen[4], older_seen, cas_model.deep_hits, cas_model.emer_deep_hits);
    $display("reservations that raised a demand %0d", act_model.reserve_raises);
    $display("flags released %0d, kept by another withhold %0d, kept past another activate %0d",
             act_model.releases, act_model.rearms, act_model.misses);
    $display("emergency floor met outside emergency %0d", cas_model.emer_floor_hits);
    finish_run();
  end

endmodule
