// Formal harness of tq_gate with free candidates, free permits and free commits.
module tq_formal_gate
  import tq_pkg::*;
#(
    parameter int unsigned PROOF = 0  // 0 order and lanes, 1 refresh-class passes
) (
    input logic clk,
    input logic rst_n,

    // Candidates
    input logic       [NUM_SUBCH-1:0][NUM_CAND-1:0]                valid,
    input cmd_class_e [NUM_SUBCH-1:0][NUM_CAND-1:0]                cls,
    input logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][   RANK_W-1:0] rank,
    input logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][NUM_BANKS-1:0] scope,
    input logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][     BG_W-1:0] bg,
    input logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][     BA_W-1:0] ba,
    input logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][   SLOT_W-1:0] slot,
    input logic       [NUM_SUBCH-1:0][NUM_CAND-1:0]                two_cycle,
    input logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][     CA_W-1:0] ca0,
    input logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][     CA_W-1:0] ca1,
    input logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][ TENANT_W-1:0] tenant,  // any map and class

    // Permits
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][   NUM_BG-1:0][FIRST_SLOT_W-1:0] first_slot,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                                  rank_ok,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                                  min_share_ok,
    input logic [NUM_SUBCH-1:0][  ALLOW_W-1:0]                                  subch_allow,
    input logic [NUM_SUBCH-1:0][  ALLOW_W-1:0]                                  chan_allow,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                                  emer_rank_ok,
    input logic [NUM_SUBCH-1:0][  ALLOW_W-1:0]                                  rd_allow,
    input logic [NUM_SUBCH-1:0][  ALLOW_W-1:0]                                  wr_allow,
    input logic [NUM_SUBCH-1:0][  ALLOW_W-1:0]                                  emer_rd_allow,
    input logic [NUM_SUBCH-1:0][  ALLOW_W-1:0]                                  emer_wr_allow,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                                  col_exempt,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]                   act_block,
    input logic                                                                 emergency,
    input logic                                                                 credit_permit,
    input logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0]                   tenant_allow,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                                  rh_permit,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]                   hot,

    // Free timebase and commits
    input logic bucket_end,
    input logic window_end,
    input logic period_end,
    input logic commit_request,
    input cfg_t commit_value
);

  localparam int unsigned HOLD_OFFERS = 3;
  localparam int unsigned LAST_RESET_CYCLE = 4;  // offer 3 is decided 4 cycles after reset
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned PASS_COUNT_W = $clog2(NUM_CAND + 1);

  localparam int unsigned PROOF_ORDER = 0;
  localparam int unsigned PROOF_REFRESH = 1;

  // UNIT
  tq_cfg_if cfg_if ();
  tq_cand_if cand_if ();
  tq_faw_if faw_if ();
  tq_budget_if budget_if ();
  tq_cas_if cas_if ();
  tq_ref_if ref_if ();
  tq_therm_if therm_if ();
  tq_ecredit_if ecredit_if ();
  tq_tenant_if tenant_if ();
  tq_rh_if rh_if ();
  tq_issue_if issue_if ();

  cand_t [NUM_SUBCH-1:0][NUM_CAND-1:0] cand;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        cand[s][c]           = '0;
        cand[s][c].valid     = valid[s][c];
        cand[s][c].cls       = cls[s][c];
        cand[s][c].rank      = rank[s][c];
        cand[s][c].bg        = bg[s][c];
        cand[s][c].ba        = ba[s][c];
        cand[s][c].scope     = scope[s][c];
        cand[s][c].slot      = slot[s][c];
        cand[s][c].two_cycle = two_cycle[s][c];
        cand[s][c].ca0       = ca0[s][c];
        cand[s][c].ca1       = ca1[s][c];
        cand[s][c].tenant    = tenant[s][c];
      end
    end
  end

  tq_formal_cfg u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .bucket_end    (bucket_end),
      .window_end    (window_end),
      .period_end    (period_end),
      .commit_request(commit_request),
      .commit_value  (commit_value),
      .started       (),
      .bucket_age    (),
      .cfg_if        (cfg_if)
  );

  always_comb begin
    cand_if.cand            = cand;
    cand_if.now             = '0;

    faw_if.first_slot       = first_slot;

    budget_if.rank_ok       = rank_ok;
    budget_if.min_share_ok  = min_share_ok;
    budget_if.subch_allow   = subch_allow;
    budget_if.chan_allow    = chan_allow;
    budget_if.emer_rank_ok  = emer_rank_ok;

    cas_if.rd_allow         = rd_allow;
    cas_if.wr_allow         = wr_allow;
    cas_if.emer_rd_allow    = emer_rd_allow;
    cas_if.emer_wr_allow    = emer_wr_allow;

    ref_if.col_exempt       = col_exempt;
    ref_if.act_block        = act_block;
    ref_if.pullin           = '0;
    ref_if.urgent           = '0;
    ref_if.rfm_req          = '0;
    ref_if.hot              = hot;
    ref_if.mmt_reach        = '0;
    ref_if.mmt_bank         = '0;

    therm_if.emergency      = emergency;
    therm_if.emergency_rise = 1'b0;
    therm_if.step           = '0;
    therm_if.step_change    = '0;
    therm_if.pd_req         = '0;

    ecredit_if.in_force     = 1'b0;
    ecredit_if.refill       = '0;
    ecredit_if.permit       = credit_permit;
    ecredit_if.level        = '0;
    ecredit_if.credit_held  = '0;

    tenant_if.allow          = tenant_allow;
    tenant_if.sum            = '0;
    tenant_if.reached        = '0;
    tenant_if.split_priority = 1'b0;
    tenant_if.reserve        = '0;
    tenant_if.reserve_tenant = '0;

    rh_if.permit             = rh_permit;
    rh_if.hot_level          = '0;
    rh_if.in_force           = 1'b0;
    rh_if.gap                = '0;
    rh_if.dropped            = '0;
  end

  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             sched_accept;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0]             phy_valid;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca0;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca1;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] phy_cs;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] phy_slot;

  tq_gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if),
      .cand_if     (cand_if),
      .faw_if      (faw_if),
      .budget_if   (budget_if),
      .cas_if      (cas_if),
      .ref_if      (ref_if),
      .therm_if    (therm_if),
      .ecredit_if  (ecredit_if),
      .tenant_if   (tenant_if),
      .rh_if       (rh_if),
      .issue_if    (issue_if),
      .sched_accept(sched_accept),
      .phy_valid   (phy_valid),
      .phy_ca0     (phy_ca0),
      .phy_ca1     (phy_ca1),
      .phy_cs      (phy_cs),
      .phy_slot    (phy_slot)
  );

  // REFERENCE
  logic                                                 reset_offer;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   passed;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   refresh_class;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   scope_held;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   earlier_left_out;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][PASS_COUNT_W-1:0] earlier_passes;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][PASS_COUNT_W-1:0] tenant_rank;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   accept_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0]                   valid_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][        CA_W-1:0] ca0_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][        CA_W-1:0] ca1_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][      RANK_W-1:0] cs_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][      SLOT_W-1:0] slot_q;

  tq_gate_model #(
      .HOLD_OFFERS     (HOLD_OFFERS),
      .LAST_RESET_CYCLE(LAST_RESET_CYCLE),
      .COUNT_W         (COUNT_W)
  ) u_model (
      .clk             (clk),
      .rst_n           (rst_n),
      .cand            (cand),
      .outcome         (issue_if.outcome),
      .reset_offer     (reset_offer),
      .passed          (passed),
      .refresh_class   (refresh_class),
      .scope_held      (scope_held),
      .earlier_left_out(earlier_left_out),
      .earlier_passes  (earlier_passes),
      .tenant_rank     (tenant_rank),
      .accept_q        (accept_q),
      .valid_q         (valid_q),
      .ca0_q           (ca0_q),
      .ca1_q           (ca1_q),
      .cs_q            (cs_q),
      .slot_q          (slot_q)
  );

  // The gate counts the same window. Checked as a lemma, since the induction would otherwise
  // start from a count that takes more steps to wrap than its depth.
  localparam int unsigned STARTUP_CYCLES = LAST_RESET_CYCLE + 1;

  always_comb begin
    if (rst_n) begin
      assert (u_gate.reset_phase == reset_offer);
      assert (32'(u_gate.startup_count) ==
              ((32'(u_model.high_count) < STARTUP_CYCLES) ? 32'(u_model.high_count) :
                                                            STARTUP_CYCLES));
    end
  end

  // The gate's countdown of each bank follows the latest of its leave-outs. Checked as a lemma, so
  // the induction need not run through three offers to learn the hold table.
  localparam int unsigned HOLD_W = $clog2(HOLD_OFFERS + 1);

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_hold
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
        logic [HOLD_W-1:0] count;

        always_comb begin
          count = '0;
          for (int k = HOLD_OFFERS - 1; k >= 0; k--) begin
            if (u_model.left_out[s][k][r][b]) count = HOLD_W'(HOLD_OFFERS - k);
          end
          if (rst_n) assert (u_gate.g_subch[s].u_hold.count[r][b] == count);
        end
      end
    end
  end

  // ORDER AND LANES
  if (PROOF == PROOF_ORDER) begin : g_order
    always_comb begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        // at most two passes
        assert ($countones(passed[s]) <= NUM_PASS);

        for (int c = 0; c < NUM_CAND; c++) begin
          // a pass is a valid candidate
          if (passed[s][c]) assert (valid[s][c]);

          // nothing passes in reset or in offers 1 to 3
          if (reset_offer) assert (!passed[s][c]);

          // no pass over a leave-out of the last three offers
          if (passed[s][c]) assert (!scope_held[s][c]);

          // a throttled class passes a closed energy credit only when exempt, forced or an
          // activate under the minimum share
          if (passed[s][c] && !credit_permit) begin
            if (cls[s][c] == CLS_ACT)
              assert (min_share_ok[s][rank[s][c]] || issue_if.outcome[s][c] == OUT_PASS_FORCED);
            if (cls[s][c] == CLS_RD || cls[s][c] == CLS_WR)
              assert (col_exempt[s][rank[s][c]] || issue_if.outcome[s][c] == OUT_PASS_FORCED);
          end

          // an activate to a hot bank passes a closed steering permit only under the minimum
          // share or forced
          if (passed[s][c] && cls[s][c] == CLS_ACT && !rh_permit[s][rank[s][c]] &&
              (hot[s][rank[s][c]] & scope[s][c]) != '0)
            assert (min_share_ok[s][rank[s][c]] || issue_if.outcome[s][c] == OUT_PASS_FORCED);

          // no pass over an earlier leave-out of the same offer
          if (passed[s][c]) assert (!earlier_left_out[s][c]);

          // an activate passes as the m-th of its tenant only within the tenant permit, unless
          // under the minimum share or forced
          if (issue_if.outcome[s][c] == OUT_PASS && cls[s][c] == CLS_ACT &&
              !min_share_ok[s][rank[s][c]])
            assert (PASS_COUNT_W'(tenant_allow[s][tenant[s][c]]) >= tenant_rank[s][c]);
        end

        // the ports carry exactly the passes of the last decision
        if (rst_n) begin
          assert (sched_accept[s] == accept_q[s]);
          assert (phy_valid[s] == valid_q[s]);
          for (int l = 0; l < NUM_PASS; l++) begin
            if (valid_q[s][l]) begin
              assert (phy_ca0[s][l] == ca0_q[s][l]);
              assert (phy_ca1[s][l] == ca1_q[s][l]);
              assert (phy_cs[s][l] == cs_q[s][l]);
              assert (phy_slot[s][l] == slot_q[s][l]);
            end
          end
        end else begin
          assert (sched_accept[s] == '0 && phy_valid[s] == '0);
        end
      end
    end
  end

  // REFRESH-CLASS PASSES
  // Refresh, refresh management and precharge pass whatever the throttles say, once they are
  // past the reset offers, holds, earlier leave-outs of their scope and the width.
  if (PROOF == PROOF_REFRESH) begin : g_refresh
    always_comb begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int c = 0; c < NUM_CAND; c++) begin
          if (valid[s][c] && refresh_class[s][c] && !reset_offer && !scope_held[s][c] &&
              !earlier_left_out[s][c] && earlier_passes[s][c] < PASS_COUNT_W'(NUM_PASS))
            assert (passed[s][c]);
        end
      end
    end
  end

endmodule
