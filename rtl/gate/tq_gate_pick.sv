// Decision of one subchannel over the candidates of one offer.
module tq_gate_pick
  import tq_pkg::*;
(
    input cand_t [NUM_CAND-1:0] cand,
    input logic reset_phase,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0] held,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0] expired,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0][FIRST_SLOT_W-1:0] first_slot,
    input logic [NUM_RANKS-1:0] rank_ok,
    input logic [NUM_RANKS-1:0] min_share_ok,
    input logic [ALLOW_W-1:0] subch_allow,
    input logic [ALLOW_W-1:0] chan_allow,
    input logic [NUM_RANKS-1:0] emer_rank_ok,
    input logic [ALLOW_W-1:0] rd_allow,
    input logic [ALLOW_W-1:0] wr_allow,
    input logic [ALLOW_W-1:0] emer_rd_allow,
    input logic [ALLOW_W-1:0] emer_wr_allow,
    input logic credit_ok,  // energy credit permit
    input logic [NUM_TENANTS-1:0][ALLOW_W-1:0] tenant_allow,
    input logic [NUM_RANKS-1:0] col_exempt,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0] act_block,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0] hot,
    input logic [NUM_RANKS-1:0] steer_permit,  // a hot activate of the rank may pass
    input logic emergency,
    output outcome_e [NUM_CAND-1:0] outcome,
    output logic [NUM_CAND-1:0] pass,
    output logic [NUM_CAND-1:0] throttle,  // outcome THROTTLE
    output logic [NUM_CAND-1:0] tracked,  // activate, read or write
    output issue_t [NUM_PASS-1:0] lane,
    output logic [NUM_PASS-1:0][CA_W-1:0] lane_ca0,
    output logic [NUM_PASS-1:0][CA_W-1:0] lane_ca1,
    output logic [NUM_RANKS-1:0] stalled,
    output logic [NUM_RANKS-1:0] offered,
    output logic [NUM_RANKS-1:0][NUM_KINDS-1:0] withheld,
    output logic [NUM_RANKS-1:0][NUM_KINDS-1:0] charged,
    output logic [NUM_CAND-1:0] credit_out,
    output logic [NUM_CAND-1:0] other_out,
    output logic [NUM_CAND-1:0] tenant_out,
    output logic [NUM_CAND-1:0] split_out,
    output logic [NUM_CAND-1:0] split_clear,
    output logic [NUM_RANKS-1:0] hot_pass,
    output logic [NUM_RANKS-1:0] steered
);

  // PERMITS FOR n = 1 AND n = 2
  // The other_* permits leave the energy credit out. They only sort leave-outs for the loop.
  logic [NUM_RANKS-1:0] act_other_one;
  logic [NUM_RANKS-1:0] act_other_two;
  logic [NUM_RANKS-1:0] act_ok_one;
  logic [NUM_RANKS-1:0] act_ok_two;
  logic                 rd_other_one;
  logic                 rd_other_two;
  logic                 wr_other_one;
  logic                 wr_other_two;
  logic                 rd_ok_one;
  logic                 rd_ok_two;
  logic                 wr_ok_one;
  logic                 wr_ok_two;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      act_other_one[r] = (min_share_ok[r] || (rank_ok[r] && subch_allow >= ALLOW_W'(1) &&
                                              chan_allow >= ALLOW_W'(1)))
                         && (!emergency || emer_rank_ok[r]);
      act_other_two[r] = (min_share_ok[r] || (rank_ok[r] && subch_allow >= ALLOW_W'(2) &&
                                              chan_allow >= ALLOW_W'(2)))
                         && (!emergency || emer_rank_ok[r]);
      act_ok_one[r] = act_other_one[r] && (min_share_ok[r] || credit_ok);
      act_ok_two[r] = act_other_two[r] && (min_share_ok[r] || credit_ok);
    end
    rd_other_one = rd_allow >= ALLOW_W'(1) && (!emergency || emer_rd_allow >= ALLOW_W'(1));
    rd_other_two = rd_allow >= ALLOW_W'(2) && (!emergency || emer_rd_allow >= ALLOW_W'(2));
    wr_other_one = wr_allow >= ALLOW_W'(1) && (!emergency || emer_wr_allow >= ALLOW_W'(1));
    wr_other_two = wr_allow >= ALLOW_W'(2) && (!emergency || emer_wr_allow >= ALLOW_W'(2));
    rd_ok_one = rd_other_one && credit_ok;
    rd_ok_two = rd_other_two && credit_ok;
    wr_ok_one = wr_other_one && credit_ok;
    wr_ok_two = wr_other_two && credit_ok;
  end

  // CHECKS THAT DO NOT DEPEND ON EARLIER OUTCOMES
  logic [NUM_CAND-1:0] is_act;
  logic [NUM_CAND-1:0] is_rd;
  logic [NUM_CAND-1:0] is_wr;
  logic [NUM_CAND-1:0] exempt;
  logic [NUM_CAND-1:0] held_hit;
  logic [NUM_CAND-1:0] early;  // activate before the first legal slot
  logic [NUM_CAND-1:0] raa_hit;
  logic [NUM_CAND-1:0] hot_hit;  // activate to a hot bank
  logic [NUM_CAND-1:0] steer_ok;
  logic [NUM_CAND-1:0] expired_hit;
  logic [NUM_CAND-1:0] permit_one;
  logic [NUM_CAND-1:0] permit_two;
  logic [NUM_CAND-1:0] permit_pair;  // second activate of its tenant
  logic [NUM_CAND-1:0] other_one;
  logic [NUM_CAND-1:0] other_two;
  logic [NUM_CAND-1:0] other_pair;
  logic [NUM_CAND-1:0] tenant_one;  // tenant permit for m = 1
  logic [NUM_CAND-1:0] tenant_two;
  logic [NUM_CAND-1:0] chan_one;
  logic [NUM_CAND-1:0] chan_two;
  logic [NUM_CAND-1:0] rest_one;  // no throttle but a channel-wide one or the credit
  logic [NUM_CAND-1:0] rest_two;
  logic [NUM_CAND-1:0] hard_one;  // refused by a throttle that no channel-wide headroom frees
  logic [NUM_CAND-1:0] hard_two;
  logic [NUM_CAND-1:0] split_applies;  // an activate outside the minimum share
  logic [NUM_CAND-1:0] credit_applies;  // the energy credit can refuse the candidate
  logic [NUM_CAND-1:0] base_ok;  // valid, out of reset, not held, legal

  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      is_act[c] = cand[c].cls == CLS_ACT;
      is_rd[c] = cand[c].cls == CLS_RD;
      is_wr[c] = cand[c].cls == CLS_WR;
      tracked[c] = is_act[c] || is_rd[c] || is_wr[c];
      exempt[c] = !tracked[c] || (!is_act[c] && col_exempt[cand[c].rank]);
      held_hit[c] = |(held[cand[c].rank] & cand[c].scope);
      early[c] = is_act[c] && ({1'b0, cand[c].slot} < first_slot[cand[c].rank][cand[c].bg]);
      raa_hit[c] = is_act[c] && |(act_block[cand[c].rank] & cand[c].scope);
      hot_hit[c] = is_act[c] && |(hot[cand[c].rank] & cand[c].scope);
      steer_ok[c] = !hot_hit[c] || steer_permit[cand[c].rank];
      expired_hit[c] = |(expired[cand[c].rank] & cand[c].scope);
      tenant_one[c] = tenant_allow[cand[c].tenant] >= ALLOW_W'(1);
      tenant_two[c] = tenant_allow[cand[c].tenant] >= ALLOW_W'(2);
      chan_one[c] = chan_allow >= ALLOW_W'(1);
      chan_two[c] = chan_allow >= ALLOW_W'(2);
      split_applies[c] = is_act[c] && !min_share_ok[cand[c].rank];
      permit_one[c]  = (is_act[c] && act_ok_one[cand[c].rank] &&
                        (min_share_ok[cand[c].rank] || (tenant_one[c] && steer_ok[c]))) ||
                       (is_rd[c] && rd_ok_one) || (is_wr[c] && wr_ok_one);
      permit_two[c]  = (is_act[c] && act_ok_two[cand[c].rank] &&
                        (min_share_ok[cand[c].rank] || (tenant_one[c] && steer_ok[c]))) ||
                       (is_rd[c] && rd_ok_two) || (is_wr[c] && wr_ok_two);
      permit_pair[c] = is_act[c] && act_ok_two[cand[c].rank] &&
                       (min_share_ok[cand[c].rank] || (tenant_two[c] && steer_ok[c]));
      other_one[c]   = (is_act[c] && act_other_one[cand[c].rank] &&
                        (min_share_ok[cand[c].rank] || (tenant_one[c] && steer_ok[c]))) ||
                       (is_rd[c] && rd_other_one) || (is_wr[c] && wr_other_one);
      other_two[c]   = (is_act[c] && act_other_two[cand[c].rank] &&
                        (min_share_ok[cand[c].rank] || (tenant_one[c] && steer_ok[c]))) ||
                       (is_rd[c] && rd_other_two) || (is_wr[c] && wr_other_two);
      other_pair[c]  = is_act[c] && act_other_two[cand[c].rank] &&
                       (min_share_ok[cand[c].rank] || (tenant_two[c] && steer_ok[c]));
      rest_one[c] = rank_ok[cand[c].rank] && subch_allow >= ALLOW_W'(1) && steer_ok[c] &&
                    (!emergency || emer_rank_ok[cand[c].rank]);
      rest_two[c] = rank_ok[cand[c].rank] && subch_allow >= ALLOW_W'(2) && steer_ok[c] &&
                    (!emergency || emer_rank_ok[cand[c].rank]);
      hard_one[c] = is_act[c] && ((emergency && !emer_rank_ok[cand[c].rank]) ||
                                  (!min_share_ok[cand[c].rank] && !rest_one[c]));
      hard_two[c] = is_act[c] && ((emergency && !emer_rank_ok[cand[c].rank]) ||
                                  (!min_share_ok[cand[c].rank] && !rest_two[c]));
      credit_applies[c] = is_rd[c] || is_wr[c] || (is_act[c] && !min_share_ok[cand[c].rank]);
      base_ok[c] = cand[c].valid && !reset_phase && !held_hit[c] && !early[c] && !raa_hit[c];
    end
  end

  // PAIRS OF CANDIDATES, [later][earlier]
  // The permits after a pass of the earlier candidate are formed here, so the chain only selects
  // them by pass bits. A later candidate with two earlier passes fails the width anyway.
  logic [NUM_CAND-1:0][NUM_CAND-1:0] overlap;  // same rank, a shared bank
  logic [NUM_CAND-1:0][NUM_CAND-1:0] same_kind;  // both activates, both reads or both writes
  logic [NUM_CAND-1:0][NUM_CAND-1:0] rank_acts;  // two activates to one rank
  logic [NUM_CAND-1:0][NUM_CAND-1:0] tenant_acts;  // two activates of one tenant
  logic [NUM_CAND-1:0][NUM_CAND-1:0] permit_after;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] other_after;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] tenant_after;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] chan_after;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] rest_after;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] hard_after;

  always_comb begin
    overlap     = '0;
    same_kind   = '0;
    rank_acts   = '0;
    tenant_acts = '0;
    for (int c = 1; c < NUM_CAND; c++) begin
      for (int e = 0; e < c; e++) begin
        overlap[c][e]   = cand[e].valid && cand[c].rank == cand[e].rank &&
                          |(cand[c].scope & cand[e].scope);
        same_kind[c][e] = (is_act[c] && is_act[e]) || (is_rd[c] && is_rd[e]) ||
                          (is_wr[c] && is_wr[e]);
        rank_acts[c][e] = is_act[c] && is_act[e] && cand[c].rank == cand[e].rank;
        tenant_acts[c][e] = is_act[c] && is_act[e] && cand[c].tenant == cand[e].tenant;
      end
    end
  end

  always_comb begin
    permit_after = '0;
    other_after  = '0;
    tenant_after = '0;
    chan_after   = '0;
    rest_after   = '0;
    hard_after   = '0;
    for (int c = 1; c < NUM_CAND; c++) begin
      for (int e = 0; e < c; e++) begin
        if (tenant_acts[c][e]) begin
          permit_after[c][e] = permit_pair[c];
          other_after[c][e]  = other_pair[c];
        end else if (same_kind[c][e]) begin
          permit_after[c][e] = permit_two[c];
          other_after[c][e]  = other_two[c];
        end else begin
          permit_after[c][e] = permit_one[c];
          other_after[c][e]  = other_one[c];
        end
        tenant_after[c][e] = tenant_acts[c][e] ? tenant_two[c] : tenant_one[c];
        chan_after[c][e]   = same_kind[c][e] ? chan_two[c] : chan_one[c];
        rest_after[c][e]   = same_kind[c][e] ? rest_two[c] : rest_one[c];
        hard_after[c][e]   = same_kind[c][e] ? hard_two[c] : hard_one[c];
      end
    end
  end

  // PRIORITY CHAIN
  // Only the pass bits of earlier candidates are carried along, everything else is ready.
  logic [NUM_CAND-1:0] order_fail;
  logic [NUM_CAND-1:0] width_fail;
  logic [NUM_CAND-1:0] second_act;
  logic [NUM_CAND-1:0] first_pass;  // no earlier candidate passed
  logic [NUM_CAND-1:0] permitted;
  logic [NUM_CAND-1:0] other_permitted;
  logic [NUM_CAND-1:0] tenant_ok;
  logic [NUM_CAND-1:0] chan_ok;
  logic [NUM_CAND-1:0] rest_ok;
  logic [NUM_CAND-1:0] hard_fail;
  logic [NUM_CAND-1:0] legal_fail;  // outcome TIMING or RAA
  logic [NUM_CAND-1:0] forced;

  always_comb begin
    logic [NUM_CAND-1:0] passed;
    passed = '0;
    for (int c = 0; c < NUM_CAND; c++) begin
      order_fail[c] = |(overlap[c] & ~passed);
      width_fail[c] = $countones(passed) >= NUM_PASS;
      second_act[c] = |(rank_acts[c] & passed);
      first_pass[c] = passed == '0;
      permitted[c] = first_pass[c] ? permit_one[c] : |(permit_after[c] & passed);
      forced[c] = !exempt[c] && !permitted[c] && expired_hit[c];
      passed[c]     = base_ok[c] && !order_fail[c] && !width_fail[c] && !second_act[c] &&
                      (exempt[c] || permitted[c] || expired_hit[c]);
    end
    pass = passed;
  end

  // Sorting of the leave-outs only, off the chain
  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      other_permitted[c] = first_pass[c] ? other_one[c] : |(other_after[c] & pass);
      tenant_ok[c]       = first_pass[c] ? tenant_one[c] : |(tenant_after[c] & pass);
      chan_ok[c]         = first_pass[c] ? chan_one[c] : |(chan_after[c] & pass);
      rest_ok[c]         = first_pass[c] ? rest_one[c] : |(rest_after[c] & pass);
      hard_fail[c]       = first_pass[c] ? hard_one[c] : |(hard_after[c] & pass);
    end
  end

  // OUTCOMES
  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      if (!cand[c].valid) outcome[c] = OUT_NONE;
      else if (reset_phase) outcome[c] = OUT_RESET;
      else if (held_hit[c]) outcome[c] = OUT_HELD;
      else if (order_fail[c]) outcome[c] = OUT_ORDER;
      else if (width_fail[c]) outcome[c] = OUT_WIDTH;
      else if (early[c] || second_act[c]) outcome[c] = OUT_TIMING;
      else if (raa_hit[c]) outcome[c] = OUT_RAA;
      else if (forced[c]) outcome[c] = OUT_PASS_FORCED;
      else if (!exempt[c] && !permitted[c]) outcome[c] = OUT_THROTTLE;
      else outcome[c] = OUT_PASS;
      throttle[c] = base_ok[c] && !order_fail[c] && !width_fail[c] && !second_act[c] &&
                    !exempt[c] && !permitted[c] && !expired_hit[c];
      credit_out[c] = throttle[c] && !credit_ok && credit_applies[c];
      other_out[c] = throttle[c] && !other_permitted[c];
      tenant_out[c] = throttle[c] && split_applies[c] && !tenant_ok[c];
      split_out[c] = throttle[c] && split_applies[c] && (!tenant_ok[c] || !chan_ok[c]) &&
                     rest_ok[c];
      legal_fail[c] = cand[c].valid && !reset_phase && !held_hit[c] && !order_fail[c] &&
                      !width_fail[c] && (early[c] || second_act[c] || raa_hit[c]);
      split_clear[c] = legal_fail[c] || (throttle[c] && hard_fail[c]);
    end
  end

  // STEERING PER RANK
  always_comb begin
    hot_pass = '0;
    steered  = '0;
    for (int c = 0; c < NUM_CAND; c++) begin
      if (pass[c] && hot_hit[c]) hot_pass[cand[c].rank] = 1'b1;
      if (throttle[c] && hot_hit[c] && !steer_permit[cand[c].rank] && !min_share_ok[cand[c].rank])
        steered[cand[c].rank] = 1'b1;
    end
  end

  // LANES
  // Lane 0 takes the first pass in offer order and lane 1 the second.
  logic [NUM_PASS-1:0][NUM_CAND-1:0] select;

  always_comb begin
    logic [NUM_PASS:0] seen;
    select = '0;
    seen = '0;
    seen[0] = 1'b1;
    for (int c = 0; c < NUM_CAND; c++) begin
      for (int l = 0; l < NUM_PASS; l++) select[l][c] = pass[c] && seen[l];
      if (pass[c]) seen = {seen[NUM_PASS-1:0], 1'b0};
    end
  end

  always_comb begin
    lane     = '0;
    lane_ca0 = '0;
    lane_ca1 = '0;
    for (int l = 0; l < NUM_PASS; l++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        if (select[l][c]) begin
          lane[l].valid  = 1'b1;
          lane[l].cls    = cand[c].cls;
          lane[l].rank   = cand[c].rank;
          lane[l].bg     = cand[c].bg;
          lane[l].ba     = cand[c].ba;
          lane[l].slot   = cand[c].slot;
          lane[l].exempt = exempt[c];
          lane[l].forced = forced[c];
          lane[l].index  = CAND_W'(c);
          lane[l].tenant = cand[c].tenant;
          lane_ca0[l]    = cand[c].ca0;
          lane_ca1[l]    = cand[c].ca1;
        end
      end
    end
  end

  // RANK SUMMARIES
  always_comb begin
    stalled  = '0;
    offered  = '0;
    withheld = '0;
    charged  = '0;
    for (int c = 0; c < NUM_CAND; c++) begin
      if (cand[c].valid) offered[cand[c].rank] = 1'b1;
      if (throttle[c]) stalled[cand[c].rank] = 1'b1;
      if (throttle[c]) withheld[cand[c].rank] |= {is_wr[c], is_rd[c], is_act[c]};
      if (pass[c]) charged[cand[c].rank] |= {is_wr[c], is_rd[c], is_act[c]};
    end
  end

  // Stamps and the second word length serve the checkers only
  logic unused_fields;
  always_comb begin
    unused_fields = 1'b0;
    for (int c = 0; c < NUM_CAND; c++) unused_fields ^= ^{cand[c].stamp, cand[c].two_cycle};
  end

endmodule
