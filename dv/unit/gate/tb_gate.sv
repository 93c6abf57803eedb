`include "tq_tb_idle.svh"

module tb_gate;
  import tq_pkg::*;
  import tb_gate_pkg::*;
  import tq_tb_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 150000;
  localparam int unsigned PHASE_CYCLES = 600;
  localparam int unsigned SCHED_CYCLES = 3000;
  localparam logic [BOUND_W-1:0] BOUND_QUIET = '1;  // no bank expires within a directed test

  // DUT
  logic clk;
  logic rst_n;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] sched_accept;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0] phy_valid;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0] phy_ca0;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0] phy_ca1;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] phy_cs;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] phy_slot;

  tq_cfg_if cfg_if ();
  tq_cand_if cand_if ();
  tq_faw_if faw_if ();
  tq_budget_if budget_if ();
  tq_cas_if cas_if ();
  tq_ref_if ref_if ();
  tq_therm_if therm_if ();
  tq_ecredit_if ecredit_if ();
  tq_tenant_if tenant_if ();
  tq_issue_if issue_if ();
  tq_rh_if rh_if ();

  tq_gate dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if.unit),
      .cand_if     (cand_if.unit),
      .faw_if      (faw_if.gate),
      .budget_if   (budget_if.gate),
      .cas_if      (cas_if.gate),
      .ref_if      (ref_if.gate),
      .therm_if    (therm_if.unit),
      .ecredit_if  (ecredit_if.gate),
      .tenant_if   (tenant_if.gate),
      .rh_if       (rh_if.gate),
      .issue_if    (issue_if.gate),
      .sched_accept(sched_accept),
      .phy_valid   (phy_valid),
      .phy_ca0     (phy_ca0),
      .phy_ca1     (phy_ca1),
      .phy_cs      (phy_cs),
      .phy_slot    (phy_slot)
  );

  tq_tb_clock u_clock (.clk(clk));

  // TESTBENCH STATE
  gate_ref         model;
  resp_t           seen;
  stim_t           base;
  int unsigned     seed;
  longint unsigned cycle;
  int unsigned     after_reset;  // 1 in the first cycle with rst_n high
  bit              illegal_offers;
  int unsigned     random_cycles;
  int unsigned     mismatches;
  int unsigned     directed_checks;
  int unsigned     directed_errors;
  int unsigned     sched_errors;
  int unsigned     sched_passes;
  int unsigned     chk_expected;
  int unsigned     sched_replays;
  int unsigned     hits_by_class                                        [NUM_OUTCOMES][NUM_CLASSES];
  int unsigned     hits_by_index                                        [NUM_OUTCOMES][   NUM_CAND];

  // Random knobs, in percent
  int unsigned     bind_pct;
  int unsigned     valid_pct;
  int unsigned     avoid_held_pct;
  int unsigned     overlap_pct;
  int unsigned     credit_closed_pct;

  // COVERAGE
  covergroup outcome_cg with function sample (
      outcome_e outcome, cmd_class_e cls, int unsigned index
  );
    cp_outcome: coverpoint outcome;
    cp_class: coverpoint cls;
    cp_index: coverpoint index {bins position[] = {[0 : NUM_CAND - 1]};}
    outcome_by_class: cross cp_outcome, cp_class;
    outcome_by_index: cross cp_outcome, cp_index;
  endgroup

  outcome_cg outcome_cov = new;

  // Energy credit leave-outs and passes over a closed credit
  int unsigned credit_only_hits;  // leave-outs only the energy credit refused
  int unsigned other_only_hits;  // leave-outs another throttle refused, credit_out clear
  int unsigned both_out_hits;
  int unsigned closed_pass_hits[NUM_CLASSES];
  int unsigned closed_min_share_hits;
  int unsigned closed_urgent_hits;
  int unsigned closed_forced_hits;

  // Tenant permits: leave-outs by kind, and passes over a tenant permit that would refuse
  int unsigned tenant_out_hits;
  int unsigned chan_split_hits;  // split_out with the tenant permit enough
  int unsigned second_tenant_passes;  // m = 2
  int unsigned tenant_min_share_hits;
  int unsigned tenant_forced_hits;

  // Steering: leave-outs, passes to hot banks by reason, and split_clear by reason
  int unsigned steered_hits;
  int unsigned hot_pass_hits;
  int unsigned steer_share_hits;  // hot pass under the minimum share, permit 0
  int unsigned steer_forced_hits;  // forced hot pass, permit 0
  int unsigned clear_legal_hits;  // split_clear for TIMING or RAA
  int unsigned clear_throttle_hits;
  int unsigned split_steered_hits;  // channel-wide headroom short, steering refuses as well

  // DRIVE, SAMPLE AND COMPARE
  task automatic drive(input stim_t stim);
    rst_n                   = stim.rst_n;
    cand_if.cand            = stim.cand;
    cand_if.now             = STAMP_W'(cycle * NUM_SLOTS);
    faw_if.first_slot       = stim.first_slot;
    budget_if.rank_ok       = stim.rank_ok;
    budget_if.min_share_ok  = stim.min_share_ok;
    budget_if.subch_allow   = stim.subch_allow;
    budget_if.chan_allow    = stim.chan_allow;
    budget_if.emer_rank_ok  = stim.emer_rank_ok;
    cas_if.rd_allow         = stim.rd_allow;
    cas_if.wr_allow         = stim.wr_allow;
    cas_if.emer_rd_allow    = stim.emer_rd_allow;
    cas_if.emer_wr_allow    = stim.emer_wr_allow;
    ref_if.col_exempt       = stim.col_exempt;
    ref_if.act_block        = stim.act_block;
    ref_if.hot              = stim.hot;
    rh_if.permit            = stim.steer_permit;
    therm_if.emergency      = stim.emergency;
    ecredit_if.permit       = stim.credit_ok;
    tenant_if.allow         = stim.tenant_allow;
    cfg_if.cfg.starve_bound = stim.starve_bound;
  endtask

  function automatic void sample_dut();
    seen.lane       = issue_if.lane;
    seen.outcome    = issue_if.outcome;
    seen.stalled    = issue_if.stalled;
    seen.offered    = issue_if.offered;
    seen.withheld   = issue_if.withheld;
    seen.charged    = issue_if.charged;
    seen.credit_out = issue_if.credit_out;
    seen.other_out  = issue_if.other_out;
    seen.tenant_out = issue_if.tenant_out;
    seen.split_out  = issue_if.split_out;
    seen.split_clear = issue_if.split_clear;
    seen.hot_pass   = issue_if.hot_pass;
    seen.steered    = issue_if.steered;
    seen.accept     = sched_accept;
    seen.phy_valid  = phy_valid;
    seen.phy_ca0    = phy_ca0;
    seen.phy_ca1    = phy_ca1;
    seen.phy_cs     = phy_cs;
    seen.phy_slot   = phy_slot;
  endfunction

  function automatic string outcome_name(logic [3:0] value);
    outcome_e outcome;
    if ($isunknown(value) || int'(value) >= NUM_OUTCOMES) return $sformatf("%b", value);
    outcome = outcome_e'(value);
    return outcome.name();
  endfunction

  function automatic string lane_text(issue_t lane);
    return $sformatf(
        "{valid %b cls %0d rank %0d bg %0d ba %0d slot %0d exempt %b forced %b index %0d tenant %0d}",
        lane.valid,
        lane.cls,
        lane.rank,
        lane.bg,
        lane.ba,
        lane.slot,
        lane.exempt,
        lane.forced,
        lane.index,
        lane.tenant
    );
  endfunction

  function automatic void mismatch(string field, string expected, string got);
    if (report(mismatches))
      $display(
          "MISMATCH seed=%0d cycle=%0d %s expected %s seen %s", seed, cycle, field, expected, got
      );
  endfunction

  function automatic void compare();
    resp_t expected;
    expected = model.resp;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        if (seen.outcome[s][c] !== expected.outcome[s][c])
          mismatch($sformatf("outcome[%0d][%0d]", s, c), outcome_name(expected.outcome[s][c]),
                   outcome_name(seen.outcome[s][c]));
      end
      for (int l = 0; l < NUM_PASS; l++) begin
        if (seen.lane[s][l] !== expected.lane[s][l])
          mismatch($sformatf("lane[%0d][%0d]", s, l), lane_text(expected.lane[s][l]), lane_text(
                   seen.lane[s][l]));
      end
    end
    if (seen.stalled !== expected.stalled)
      mismatch("stalled", $sformatf("%b", expected.stalled), $sformatf("%b", seen.stalled));
    if (seen.offered !== expected.offered)
      mismatch("offered", $sformatf("%b", expected.offered), $sformatf("%b", seen.offered));
    if (seen.withheld !== expected.withheld)
      mismatch("withheld", $sformatf("%b", expected.withheld), $sformatf("%b", seen.withheld));
    if (seen.charged !== expected.charged)
      mismatch("charged", $sformatf("%b", expected.charged), $sformatf("%b", seen.charged));
    if (seen.credit_out !== expected.credit_out)
      mismatch("credit_out", $sformatf("%b", expected.credit_out), $sformatf("%b", seen.credit_out
               ));
    if (seen.other_out !== expected.other_out)
      mismatch("other_out", $sformatf("%b", expected.other_out), $sformatf("%b", seen.other_out));
    if (seen.tenant_out !== expected.tenant_out)
      mismatch("tenant_out", $sformatf("%b", expected.tenant_out), $sformatf("%b", seen.tenant_out
               ));
    if (seen.split_out !== expected.split_out)
      mismatch("split_out", $sformatf("%b", expected.split_out), $sformatf("%b", seen.split_out));
    if (seen.split_clear !== expected.split_clear)
      mismatch("split_clear", $sformatf("%b", expected.split_clear), $sformatf(
               "%b", seen.split_clear));
    if (seen.hot_pass !== expected.hot_pass)
      mismatch("hot_pass", $sformatf("%b", expected.hot_pass), $sformatf("%b", seen.hot_pass));
    if (seen.steered !== expected.steered)
      mismatch("steered", $sformatf("%b", expected.steered), $sformatf("%b", seen.steered));
    if (seen.accept !== expected.accept)
      mismatch("sched_accept", $sformatf("%b", expected.accept), $sformatf("%b", seen.accept));
    if (seen.phy_valid !== expected.phy_valid)
      mismatch("phy_valid", $sformatf("%b", expected.phy_valid), $sformatf("%b", seen.phy_valid));
    if (seen.phy_ca0 !== expected.phy_ca0)
      mismatch("phy_ca0", $sformatf("%h", expected.phy_ca0), $sformatf("%h", seen.phy_ca0));
    if (seen.phy_ca1 !== expected.phy_ca1)
      mismatch("phy_ca1", $sformatf("%h", expected.phy_ca1), $sformatf("%h", seen.phy_ca1));
    if (seen.phy_cs !== expected.phy_cs)
      mismatch("phy_cs", $sformatf("%h", expected.phy_cs), $sformatf("%h", seen.phy_cs));
    if (seen.phy_slot !== expected.phy_slot)
      mismatch("phy_slot", $sformatf("%h", expected.phy_slot), $sformatf("%h", seen.phy_slot));
  endfunction

  function automatic void cover_cycle(const ref stim_t stim);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        if (stim.cand[s][c].valid) begin
          outcome_e outcome;
          outcome = model.resp.outcome[s][c];
          outcome_cov.sample(outcome, stim.cand[s][c].cls, c);
          hits_by_class[outcome][stim.cand[s][c].cls]++;
          hits_by_index[outcome][c]++;
          if (model.resp.credit_out[s][c] && model.resp.other_out[s][c]) both_out_hits++;
          else if (model.resp.credit_out[s][c]) credit_only_hits++;
          else if (model.resp.other_out[s][c]) other_only_hits++;
          if (model.resp.tenant_out[s][c]) tenant_out_hits++;
          else if (model.resp.split_out[s][c]) chan_split_hits++;
          cover_steering(stim, s, c);
        end
      end
      cover_tenants(stim, s);
      if (model.resp.steered[s] != '0) steered_hits++;
      if (model.resp.hot_pass[s] != '0) hot_pass_hits++;
      // Passes over a closed energy credit, by the reason they were let through
      for (int l = 0; l < NUM_PASS; l++) begin
        issue_t lane;
        lane = model.resp.lane[s][l];
        if (!lane.valid || stim.credit_ok) continue;
        closed_pass_hits[lane.cls]++;
        if (lane.forced) closed_forced_hits++;
        else if (lane.cls == CLS_ACT && stim.min_share_ok[s][lane.rank]) closed_min_share_hits++;
        else if ((lane.cls == CLS_RD || lane.cls == CLS_WR) && lane.exempt) closed_urgent_hits++;
      end
    end
  endfunction

  function automatic void cover_steering(const ref stim_t stim, input int s, input int c);
    cand_t    cand;
    outcome_e outcome;
    bit       refused;
    cand = stim.cand[s][c];
    outcome = model.resp.outcome[s][c];
    if (cand.cls != CLS_ACT) return;
    refused = stim.hot[s][cand.rank][int'(cand.bg)*BANKS_PER_BG+int'(cand.ba)] &&
        !stim.steer_permit[s][cand.rank];
    if (model.resp.split_clear[s][c]) begin
      if (outcome == OUT_THROTTLE) clear_throttle_hits++;
      else clear_legal_hits++;
    end
    if (!refused) return;
    if (outcome == OUT_PASS_FORCED) steer_forced_hits++;
    if (outcome == OUT_PASS && stim.min_share_ok[s][cand.rank]) steer_share_hits++;
    if (outcome == OUT_THROTTLE && !stim.min_share_ok[s][cand.rank] &&
        (stim.tenant_allow[s][cand.tenant] == '0 || stim.chan_allow[s] == '0))
      split_steered_hits++;
  endfunction

  // Activates that pass although their tenant permit is short, and second activates of a tenant
  function automatic void cover_tenants(const ref stim_t stim, input int s);
    int unsigned passes[NUM_TENANTS];
    foreach (passes[t]) passes[t] = 0;
    for (int l = 0; l < NUM_PASS; l++) begin
      issue_t lane;
      int     tenant;
      lane = model.resp.lane[s][l];
      tenant = int'(lane.tenant);
      if (!lane.valid || lane.cls != CLS_ACT) continue;
      passes[tenant]++;
      if (passes[tenant] == 2) second_tenant_passes++;
      if (int'(stim.tenant_allow[s][tenant]) < passes[tenant]) begin
        if (lane.forced) tenant_forced_hits++;
        else if (stim.min_share_ok[s][lane.rank]) tenant_min_share_hits++;
      end
    end
  endfunction

  // Subchannels whose last offer put a two-cycle candidate in slot 7
  logic [NUM_SUBCH-1:0] spill_last;

  // One cycle: drive after the rising edge, compare in the middle, advance the model at the edge
  task automatic run_cycle(input stim_t stim);
    drive(stim);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      spill_last[s] = 1'b0;
      for (int c = 0; c < NUM_CAND; c++) begin
        if (stim.rst_n && stim.cand[s][c].valid && stim.cand[s][c].two_cycle &&
            stim.cand[s][c].slot == SLOT_W'(NUM_SLOTS - 1))
          spill_last[s] = 1'b1;
      end
    end
    @(negedge clk);
    model.decide(stim);
    sample_dut();
    compare();
    cover_cycle(stim);
    model.advance(stim);
    after_reset = stim.rst_n ? after_reset + 1 : 0;
    @(posedge clk);
    #1;
    cycle++;
  endtask

  // DIRECTED TEST HELPERS
  function automatic void directed_fail(string tag, string text);
    if (report(directed_errors))
      $display("DIRECTED %s seed=%0d cycle=%0d %s", tag, seed, cycle - 1, text);
  endfunction

  function automatic void expect_outcome(string tag, int s, int c, outcome_e expected);
    directed_checks++;
    if (seen.outcome[s][c] !== expected)
      directed_fail(tag, $sformatf(
                    "outcome[%0d][%0d] expected %s seen %s",
                    s,
                    c,
                    expected.name(),
                    outcome_name(
                        seen.outcome[s][c]
                    )
                    ));
  endfunction

  function automatic void expect_offer(string tag, int s, outcome_e o0, outcome_e o1, outcome_e o2,
                                       outcome_e o3);
    expect_outcome(tag, s, 0, o0);
    expect_outcome(tag, s, 1, o1);
    expect_outcome(tag, s, 2, o2);
    expect_outcome(tag, s, 3, o3);
  endfunction

  // Lane l carries candidate index, or is empty when index is negative
  function automatic void expect_lane(string tag, int s, int l, int index, bit exempt = 0,
                                      bit forced = 0);
    directed_checks++;
    if (index < 0) begin
      if (seen.lane[s][l].valid !== 1'b0)
        directed_fail(tag, $sformatf(
                      "lane[%0d][%0d] expected empty seen %s", s, l, lane_text(seen.lane[s][l])));
    end else if (seen.lane[s][l].valid !== 1'b1 || seen.lane[s][l].index !== CAND_W'(index) ||
                 seen.lane[s][l].exempt !== exempt || seen.lane[s][l].forced !== forced) begin
      directed_fail(tag, $sformatf(
                    "lane[%0d][%0d] expected index %0d exempt %b forced %b seen %s",
                    s,
                    l,
                    index,
                    exempt,
                    forced,
                    lane_text(
                        seen.lane[s][l]
                    )
                    ));
    end
  endfunction

  function automatic void expect_true(string tag, bit condition, string text);
    directed_checks++;
    if (!condition) directed_fail(tag, text);
  endfunction

  function automatic stim_t empty_stim();
    stim_t stim;
    stim = base;
    stim.cand = '0;
    return stim;
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) run_cycle(empty_stim());
  endtask

  // Reset, then the two empty cycles and the three reset offers, all without candidates
  task automatic reset_block(int unsigned low_cycles);
    stim_t stim;
    stim = empty_stim();
    stim.rst_n = 1'b0;
    repeat (low_cycles) run_cycle(stim);
    idle(2 + RESET_OFFERS);
  endtask

  // Throttle every activate, read and write
  function automatic void close_throttles(ref stim_t stim);
    stim.rank_ok       = '0;
    stim.min_share_ok  = '0;
    stim.subch_allow   = '0;
    stim.chan_allow    = '0;
    stim.rd_allow      = '0;
    stim.wr_allow      = '0;
    stim.emer_rank_ok  = '0;
    stim.emer_rd_allow = '0;
    stim.emer_wr_allow = '0;
    stim.credit_ok     = 1'b0;
  endfunction

  `include "tb_gate_directed.svh"

  // RANDOM TRAFFIC
  function automatic cmd_class_e random_class();
    cmd_class_e exempt[12] = '{
        CLS_PRE_PB,
        CLS_PRE_SB,
        CLS_PRE_AB,
        CLS_REF_AB,
        CLS_REF_SB,
        CLS_RFM_AB,
        CLS_RFM_SB,
        CLS_MODE,
        CLS_PDE,
        CLS_SRE,
        CLS_EXIT,
        CLS_UNKNOWN
    };
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 30) return CLS_ACT;
    if (pick < 55) return CLS_RD;
    if (pick < 78) return CLS_WR;
    if (pick < 90) return CLS_PRE_PB;
    return exempt[$urandom_range(11)];
  endfunction

  function automatic void random_offer(ref stim_t stim, input int s);
    logic [NUM_SLOTS:0] busy;
    busy = '0;
    busy[0] = spill_last[s];
    for (int c = 0; c < NUM_CAND; c++) begin
      if ($urandom_range(99) >= valid_pct) continue;
      for (int attempt = 0; attempt < 6; attempt++) begin
        cand_t cand;
        bit    overlap;
        int    slot;
        cand = make_cand(
            random_class(),
            ($urandom_range(
                99
            ) < 60) ? $urandom_range(
                1
            ) : $urandom_range(
                NUM_RANKS - 1
            ),
            $urandom_range(
                NUM_BG - 1
            ),
            $urandom_range(
                BANKS_PER_BG - 1
            ),
            0
        );
        overlap = 0;
        for (int e = 0; e < c; e++) begin
          if (stim.cand[s][e].valid && stim.cand[s][e].rank == cand.rank &&
              (stim.cand[s][e].scope & cand.scope) != '0)
            overlap = 1;
        end
        if (overlap && !(illegal_offers && $urandom_range(99) < overlap_pct)) continue;
        if (cand.cls == CLS_ACT && (model.act_last[s][cand.rank] & cand.scope) != '0) continue;
        if (model.is_held(s, int'(cand.rank), cand.scope) && $urandom_range(99) < avoid_held_pct)
          continue;
        slot = $urandom_range(NUM_SLOTS - 1);
        if (busy[slot] || (cand.two_cycle && busy[slot+1])) continue;
        cand.slot  = SLOT_W'(slot);
        busy[slot] = 1'b1;
        if (cand.two_cycle) busy[slot+1] = 1'b1;
        // Few tenants, so two activates of one tenant meet often
        cand.tenant = ($urandom_range(99) < 70) ? TENANT_W'($urandom_range(1)) :
            TENANT_W'($urandom_range(NUM_TENANTS - 1));
        stim.cand[s][c] = cand;
        break;
      end
    end
  endfunction

  function automatic void random_permits(ref stim_t stim, input int unsigned pct);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int g = 0; g < NUM_BG; g++) begin
          stim.first_slot[s][r][g] = ($urandom_range(99) < pct) ?
              FIRST_SLOT_W'($urandom_range(NUM_SLOTS)) : '0;
        end
        stim.rank_ok[s][r]      = !($urandom_range(99) < pct);
        stim.min_share_ok[s][r] = $urandom_range(99) < 20;
        stim.emer_rank_ok[s][r] = !($urandom_range(99) < pct);
        stim.col_exempt[s][r]   = $urandom_range(99) < 15;
        stim.act_block[s][r]    = '0;
        if ($urandom_range(99) < pct / 4) stim.act_block[s][r] = NUM_BANKS'($urandom & $urandom);
        stim.hot[s][r] = ($urandom_range(99) < pct) ? NUM_BANKS'($urandom) : '0;
        stim.steer_permit[s][r] = !($urandom_range(99) < pct);
      end
      stim.subch_allow[s] = ($urandom_range(99) < pct) ? ALLOW_W'($urandom_range(1)) :
          ALLOW_W'(NUM_PASS);
      stim.chan_allow[s] = ($urandom_range(99) < pct) ? ALLOW_W'($urandom_range(1)) :
          ALLOW_W'(NUM_PASS);
      stim.rd_allow[s] = ($urandom_range(99) < pct) ? ALLOW_W'($urandom_range(1)) :
          ALLOW_W'(NUM_PASS);
      stim.wr_allow[s] = ($urandom_range(99) < pct) ? ALLOW_W'($urandom_range(1)) :
          ALLOW_W'(NUM_PASS);
      stim.emer_rd_allow[s] = ($urandom_range(99) < pct) ? ALLOW_W'($urandom_range(1)) :
          ALLOW_W'(NUM_PASS);
      stim.emer_wr_allow[s] = ($urandom_range(99) < pct) ? ALLOW_W'($urandom_range(1)) :
          ALLOW_W'(NUM_PASS);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        stim.tenant_allow[s][t] = ($urandom_range(99) < pct) ? ALLOW_W'($urandom_range(1)) :
            ALLOW_W'(NUM_PASS);
      end
    end
    stim.credit_ok = $urandom_range(99) >= credit_closed_pct;
  endfunction

  // Offers and permits of one random cycle; candidates only once offer 1 can reach the gate
  function automatic stim_t random_stim(int unsigned pct);
    stim_t stim;
    stim = base;
    stim.cand = '0;
    random_permits(stim, pct);
    if (model.high_cycles >= 2) begin
      for (int s = 0; s < NUM_SUBCH; s++) random_offer(stim, s);
      // Aim activates at the first legal slot and at blocked banks
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int c = 0; c < NUM_CAND; c++) begin
          cand_t cand;
          cand = stim.cand[s][c];
          if (cand.valid && cand.cls == CLS_ACT) begin
            if ($urandom_range(99) < pct)
              stim.first_slot[s][cand.rank][cand.bg] = FIRST_SLOT_W'(int'(cand.slot) + int'($urandom_range(
                  1
              )));
            if ($urandom_range(99) < pct / 3)
              stim.act_block[s][cand.rank][int'(cand.bg)*BANKS_PER_BG+int'(cand.ba)] = 1'b1;
            if ($urandom_range(99) < pct)
              stim.hot[s][cand.rank][int'(cand.bg)*BANKS_PER_BG+int'(cand.ba)] = 1'b1;
          end
        end
      end
    end
    return stim;
  endfunction

  task automatic test_random(int unsigned cycles);
    int unsigned               pct_choices   [ 6] = '{0, 5, 20, 40, 70, 95};
    logic        [BOUND_W-1:0] bound_choices [10] = '{0, 3, 4, 16, 17, 23, 64, 100, 1024, 16'hFFFF};
    int unsigned               credit_choices[ 5] = '{0, 10, 50, 90, 100};
    int unsigned               low_left;
    low_left = 0;
    for (int unsigned i = 0; i < cycles; i++) begin
      stim_t stim;
      if (i % PHASE_CYCLES == 0) begin
        bind_pct          = pct_choices[$urandom_range(5)];
        valid_pct         = 40 + 20 * $urandom_range(3);
        avoid_held_pct    = 50 + 25 * $urandom_range(2);
        base.starve_bound = bound_choices[$urandom_range(9)];
        credit_closed_pct = credit_choices[$urandom_range(4)];
      end
      if ($urandom_range(999) == 0) base.starve_bound = bound_choices[$urandom_range(9)];
      if ($urandom_range(99) < 2) base.emergency = !base.emergency;
      // Only the first reset cycle can carry candidates, as random_stim waits for offer 1
      stim = random_stim(bind_pct);
      if (low_left == 0 && $urandom_range(1999) == 0) low_left = 1 + $urandom_range(3);
      if (low_left != 0) begin
        stim.rst_n = 1'b0;
        low_left--;
      end
      run_cycle(stim);
    end
    base.emergency = 1'b0;
    base.starve_bound = BOUND_QUIET;
    credit_closed_pct = 0;
  endtask


  `include "tb_gate_cases.svh"

  // SUMMARY
  function automatic int unsigned missing_coverage();
    int unsigned missing;
    missing = 0;
    for (int o = 1; o < NUM_OUTCOMES; o++) begin
      int unsigned total;
      outcome_e    outcome;
      outcome = outcome_e'(o);
      total   = 0;
      for (int c = 0; c < NUM_CAND; c++) total += hits_by_index[o][c];
      if (outcome == OUT_ORDER && !illegal_offers) continue;
      // Width needs two earlier passes and order one earlier candidate
      for (
          int c = (outcome == OUT_WIDTH) ? 2 : (outcome == OUT_ORDER) ? 1 : 0; c < NUM_CAND; c++
      ) begin
        if (hits_by_index[o][c] == 0) begin
          $display("COVERAGE seed=%0d %s never seen at candidate %0d", seed, outcome.name(), c);
          missing++;
        end
      end
      if (total == 0) begin
        $display("COVERAGE seed=%0d %s never seen", seed, outcome.name());
        missing++;
      end
    end
    for (int cls = 1; cls < NUM_CLASSES; cls++) begin
      if (hits_by_class[OUT_PASS][cls] == 0) begin
        $display("COVERAGE seed=%0d no pass of class %0d", seed, cls);
        missing++;
      end
    end
    foreach (hits_by_class[o, cls]) begin
      if (cls == int'(CLS_ACT) || cls == int'(CLS_RD) || cls == int'(CLS_WR)) continue;
      if ((o == int'(OUT_THROTTLE) || o == int'(OUT_PASS_FORCED) || o == int'(OUT_TIMING) ||
           o == int'(OUT_RAA)) &&
          hits_by_class[o][cls] != 0) begin
        $display("COVERAGE seed=%0d class %0d got outcome %0d", seed, cls, o);
        missing++;
      end
    end
    if (credit_only_hits == 0 || other_only_hits == 0 || both_out_hits == 0) begin
      $display(
          "COVERAGE seed=%0d leave-outs by the credit alone %0d, by another alone %0d, both %0d",
          seed, credit_only_hits, other_only_hits, both_out_hits);
      missing++;
    end
    if (tenant_out_hits == 0 || chan_split_hits == 0 || second_tenant_passes == 0 ||
        tenant_min_share_hits == 0 || tenant_forced_hits == 0) begin
      $display(
          "COVERAGE seed=%0d tenant_out %0d channel split %0d second of a tenant %0d over a tenant permit: min share %0d forced %0d",
          seed, tenant_out_hits, chan_split_hits, second_tenant_passes, tenant_min_share_hits,
          tenant_forced_hits);
      missing++;
    end
    if (steered_hits == 0 || hot_pass_hits == 0 || steer_share_hits == 0 ||
        steer_forced_hits == 0 || clear_legal_hits == 0 || clear_throttle_hits == 0 ||
        split_steered_hits == 0 || model.restarts == 0 || model.expired_restarts == 0) begin
      $display(
          "COVERAGE seed=%0d steered %0d hot passes %0d: min share %0d forced %0d split_clear %0d/%0d split held by steering %0d restarts %0d/%0d",
          seed, steered_hits, hot_pass_hits, steer_share_hits, steer_forced_hits,
          clear_legal_hits, clear_throttle_hits, split_steered_hits, model.restarts,
          model.expired_restarts);
      missing++;
    end
    if (closed_min_share_hits == 0 || closed_urgent_hits == 0 || closed_forced_hits == 0 ||
        closed_pass_hits[CLS_REF_AB] == 0 || closed_pass_hits[CLS_PRE_PB] == 0) begin
      $display(
          "COVERAGE seed=%0d closed credit passes: min share %0d urgent %0d forced %0d REF %0d PRE %0d",
          seed, closed_min_share_hits, closed_urgent_hits, closed_forced_hits,
          closed_pass_hits[CLS_REF_AB], closed_pass_hits[CLS_PRE_PB]);
      missing++;
    end
    return missing;
  endfunction

  initial begin
    int unsigned chk_failures;
    int unsigned missing;
    bit          pass;
    string       mode;
    string       summary;
    string       case_index;
    seed = seed_from_args();
    random_cycles = count_from_args("cycles", RANDOM_CYCLES);
    illegal_offers = $test$plusargs("tq_gate_illegal_offers");
    model = new;
    cycle = 0;
    after_reset = 0;
    bind_pct = 0;
    case_errors = 0;
    case_checks = 0;
    case_files = 0;
    chk_expected = 0;
    spill_last = '0;
    valid_pct = 80;
    avoid_held_pct = 90;
    overlap_pct = 30;
    credit_closed_pct = 0;
    credit_only_hits = 0;
    other_only_hits = 0;
    both_out_hits = 0;
    closed_min_share_hits = 0;
    closed_urgent_hits = 0;
    closed_forced_hits = 0;
    tenant_out_hits = 0;
    chan_split_hits = 0;
    second_tenant_passes = 0;
    tenant_min_share_hits = 0;
    tenant_forced_hits = 0;
    steered_hits = 0;
    hot_pass_hits = 0;
    steer_share_hits = 0;
    steer_forced_hits = 0;
    clear_legal_hits = 0;
    clear_throttle_hits = 0;
    split_steered_hits = 0;
    foreach (closed_pass_hits[cls]) closed_pass_hits[cls] = 0;
    foreach (hits_by_class[o, cls]) hits_by_class[o][cls] = 0;
    foreach (hits_by_index[o, c]) hits_by_index[o][c] = 0;
    `TQ_TB_IDLE_CFG(cfg_if)
    `TQ_TB_IDLE_THERM(therm_if)
    `TQ_TB_IDLE_REF(ref_if)
    base = open_stim(BOUND_QUIET);

    @(posedge clk);
    #1;
    reset_block(3);
    test_width();
    test_holds();
    test_replay();
    test_first_slot();
    test_two_activates();
    test_raa();
    test_act_permits();
    test_col_permits();
    test_col_exempt();
    test_exempt_classes();
    test_credit_permit();
    test_tenant_permits();
    test_tenant_sorting();
    test_tenant_holds();
    if (illegal_offers) begin
      test_order();
      test_slot7_spill();
    end
    if ($value$plusargs("cases=%s", case_index)) replay_cases(case_index);
    test_starvation();
    test_starve_restart();
    test_tenant_override();
    test_steering();
    test_bound_change();
    test_reset();
    test_scheduler();
    test_random(random_cycles);
    idle(4);

    chk_failures = dut.u_chk.failures;
    missing = missing_coverage();
    pass = mismatches == 0 && directed_errors == 0 && sched_errors == 0 &&
           chk_failures == chk_expected &&
           missing == 0 && directed_checks > 0 && case_errors == 0;
    mode = illegal_offers ? "illegal" : "legal";
    summary = $sformatf("tb_gate seed=%0d offers=%s cycles=%0d mismatches=%0d", seed, mode, cycle,
                        mismatches);
    summary = {summary, $sformatf(" directed_errors=%0d/%0d", directed_errors, directed_checks)};
    summary = {
      summary,
      $sformatf(
          " scheduler_passes=%0d scheduler_replays=%0d scheduler_errors=%0d",
          sched_passes,
          sched_replays,
          sched_errors
      )
    };
    summary = {
      summary,
      $sformatf(" case_files=%0d case_errors=%0d/%0d", case_files, case_errors, case_checks)
    };
    summary = {
      summary,
      $sformatf(
          " credit_leave_outs=%0d/%0d/%0d closed_credit_passes=%0d/%0d/%0d",
          credit_only_hits,
          other_only_hits,
          both_out_hits,
          closed_min_share_hits,
          closed_urgent_hits,
          closed_forced_hits
      )
    };
    summary = {
      summary,
      $sformatf(
          " tenant_leave_outs=%0d/%0d tenant_passes=%0d/%0d/%0d",
          tenant_out_hits,
          chan_split_hits,
          second_tenant_passes,
          tenant_min_share_hits,
          tenant_forced_hits
      )
    };
    summary = {
      summary,
      $sformatf(
          " steering=%0d/%0d/%0d/%0d split_clear=%0d/%0d restarts=%0d/%0d",
          steered_hits,
          hot_pass_hits,
          steer_share_hits,
          steer_forced_hits,
          clear_legal_hits,
          clear_throttle_hits,
          model.restarts,
          model.expired_restarts
      )
    };
    summary = {
      summary,
      $sformatf(
          " checker_failures=%0d (expected %0d) coverage_holes=%0d",
          chk_failures,
          chk_expected,
          missing
      )
    };
    $display("%s %s", summary, pass ? "PASS" : "FAIL");
    end_run(pass, "tb_gate");
  end

endmodule
