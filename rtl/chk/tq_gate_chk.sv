// Bound checks of the gate: scheduler obligations, holds, lanes, responses, leave-out sorting.
module tq_gate_chk
  import tq_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input cand_t    [NUM_SUBCH-1:0][   NUM_CAND-1:0]                cand,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0]                col_exempt,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0]                rank_ok,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0]                min_share_ok,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0]                emer_rank_ok,
    input logic     [NUM_SUBCH-1:0][    ALLOW_W-1:0]                subch_allow,
    input logic     [NUM_SUBCH-1:0][    ALLOW_W-1:0]                rd_allow,
    input logic     [NUM_SUBCH-1:0][    ALLOW_W-1:0]                wr_allow,
    input logic     [NUM_SUBCH-1:0][    ALLOW_W-1:0]                emer_rd_allow,
    input logic     [NUM_SUBCH-1:0][    ALLOW_W-1:0]                emer_wr_allow,
    input logic                                                     emergency,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0][NUM_BANKS-1:0] hot,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0]                steer_permit,
    input logic                                                     credit_ok,
    input logic     [NUM_SUBCH-1:0][   NUM_CAND-1:0]                credit_out,
    input logic     [NUM_SUBCH-1:0][   NUM_CAND-1:0]                other_out,
    input logic     [NUM_SUBCH-1:0][NUM_TENANTS-1:0][  ALLOW_W-1:0] tenant_allow,
    input logic     [NUM_SUBCH-1:0][    ALLOW_W-1:0]                chan_allow,
    input logic     [NUM_SUBCH-1:0][   NUM_CAND-1:0]                tenant_out,
    input logic     [NUM_SUBCH-1:0][   NUM_CAND-1:0]                split_out,
    input logic     [NUM_SUBCH-1:0][   NUM_CAND-1:0]                split_clear,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0]                hot_pass,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0]                steered,
    input outcome_e [NUM_SUBCH-1:0][   NUM_CAND-1:0]                outcome,
    input issue_t   [NUM_SUBCH-1:0][   NUM_PASS-1:0]                lane,
    input logic     [NUM_SUBCH-1:0][   NUM_CAND-1:0]                sched_accept,
    input logic     [NUM_SUBCH-1:0][   NUM_PASS-1:0]                phy_valid,
    input logic     [NUM_SUBCH-1:0][   NUM_PASS-1:0][     CA_W-1:0] phy_ca0,
    input logic     [NUM_SUBCH-1:0][   NUM_PASS-1:0][     CA_W-1:0] phy_ca1,
    input logic     [NUM_SUBCH-1:0][   NUM_PASS-1:0][   RANK_W-1:0] phy_cs,
    input logic     [NUM_SUBCH-1:0][   NUM_PASS-1:0][   SLOT_W-1:0] phy_slot
);

  localparam int unsigned HOLD_OFFERS = 3;
  localparam int unsigned FIRST_OFFER_CYCLE = 2;  // cycles after reset before offer 1 is decided
  localparam int unsigned LAST_RESET_CYCLE = 4;  // offer 3
  localparam int unsigned COUNT_W = 3;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(NUM_SLOTS - 1);
  localparam int unsigned CA_ONE_WORD = 1;  // CA1 high in the first word

  // Failures are counted for testbenches that run on past the first one. The slot 7 checks also
  // count their own, so a testbench can tell that they fired.
  int unsigned failures = 0;
  int unsigned offer_spill_failures = 0;
  int unsigned phy_spill_failures = 0;

  // A unit testbench that offers overlapping scopes on purpose turns the bank obligation off
  bit relax_banks;
  initial relax_banks = $test$plusargs("tq_gate_illegal_offers");

  // CYCLES SINCE RESET
  logic [COUNT_W-1:0] high_count;

  always_ff @(posedge clk) begin
    if (!rst_n) high_count <= '0;
    else if (high_count != '1) high_count <= high_count + 1'b1;
  end

  // PASSES AND LEAVE-OUTS
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] passed;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][NUM_SLOTS-1:0] occupied;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        passed[s][c] = outcome[s][c] == OUT_PASS || outcome[s][c] == OUT_PASS_FORCED;
        occupied[s][c] = '0;
        occupied[s][c][cand[s][c].slot] = 1'b1;
        if (cand[s][c].two_cycle && cand[s][c].slot != SLOT_W'(NUM_SLOTS - 1))
          occupied[s][c][cand[s][c].slot+1] = 1'b1;
      end
    end
  end

  // COUNTS OF THE OFFER
  // n and m of every candidate: the passes of its kind, and the activates of its tenant, earlier
  // in the offer, plus one.
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]              is_act;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]              is_rd;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]              is_wr;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][COUNT_W-1:0] act_n;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][COUNT_W-1:0] act_m;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][COUNT_W-1:0] col_n;  // reads, or writes, of the offer
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][ALLOW_W-1:0] own_allow;  // permit of the tenant
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]              split_applies;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]              hot_hit;  // activate to a hot bank
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]              steer_refuses;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]              rest_ok;  // no throttle but a channel-wide one
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]              other_refuses;  // with the credit open

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        logic [RANK_W-1:0] rank;
        rank         = cand[s][c].rank;
        is_act[s][c] = cand[s][c].valid && cand[s][c].cls == CLS_ACT;
        is_rd[s][c]  = cand[s][c].valid && cand[s][c].cls == CLS_RD;
        is_wr[s][c]  = cand[s][c].valid && cand[s][c].cls == CLS_WR;
        act_n[s][c]  = COUNT_W'(1);
        act_m[s][c]  = COUNT_W'(1);
        col_n[s][c]  = COUNT_W'(1);
        for (int e = 0; e < c; e++) begin
          if (passed[s][e] && cand[s][e].cls == CLS_ACT) begin
            act_n[s][c] += COUNT_W'(1);
            if (cand[s][e].tenant == cand[s][c].tenant) act_m[s][c] += COUNT_W'(1);
          end
          if (passed[s][e] && cand[s][e].cls == cand[s][c].cls) col_n[s][c] += COUNT_W'(1);
        end
        own_allow[s][c] = tenant_allow[s][cand[s][c].tenant];
        split_applies[s][c] = outcome[s][c] == OUT_THROTTLE && is_act[s][c] &&
                              !min_share_ok[s][rank];
        hot_hit[s][c] = is_act[s][c] && |(hot[s][rank] & cand[s][c].scope);
        steer_refuses[s][c] = hot_hit[s][c] && !steer_permit[s][rank];
        rest_ok[s][c] = rank_ok[s][rank] && COUNT_W'(subch_allow[s]) >= act_n[s][c] &&
                        !steer_refuses[s][c] && (!emergency || emer_rank_ok[s][rank]);
        if (is_act[s][c])
          other_refuses[s][c] = (emergency && !emer_rank_ok[s][rank]) ||
                                !(min_share_ok[s][rank] ||
                                  (rest_ok[s][c] && COUNT_W'(chan_allow[s]) >= act_n[s][c] &&
                                   COUNT_W'(own_allow[s][c]) >= act_m[s][c]));
        else if (is_rd[s][c])
          other_refuses[s][c] = COUNT_W'(rd_allow[s]) < col_n[s][c] ||
                                (emergency && COUNT_W'(emer_rd_allow[s]) < col_n[s][c]);
        else if (is_wr[s][c])
          other_refuses[s][c] = COUNT_W'(wr_allow[s]) < col_n[s][c] ||
                                (emergency && COUNT_W'(emer_wr_allow[s]) < col_n[s][c]);
        else other_refuses[s][c] = 1'b0;
      end
    end
  end

  // ACTIVATES OF THE LAST OFFER
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] act_passed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_passed_q <= '0;
    end else begin
      act_passed_q <= '0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int l = 0; l < NUM_PASS; l++) begin
          if (lane[s][l].valid && lane[s][l].cls == CLS_ACT)
            act_passed_q[s][lane[s][l].rank][{lane[s][l].bg, lane[s][l].ba}] <= 1'b1;
        end
      end
    end
  end

  // SLOT 7 INTO THE NEXT OFFER
  // A two-cycle command in slot 7 puts its second word in slot 0 of the next offer. The scheduler
  // offers nothing in that slot while such a candidate is in flight, and the PHY lanes of the next
  // cycle carry nothing in it.
  logic [NUM_SUBCH-1:0] offer_spill;
  logic [NUM_SUBCH-1:0] offer_spill_q;
  logic [NUM_SUBCH-1:0] offer_slot0;
  logic [NUM_SUBCH-1:0] phy_spill;
  logic [NUM_SUBCH-1:0] phy_spill_q;
  logic [NUM_SUBCH-1:0] phy_slot0;

  always_comb begin
    offer_spill = '0;
    offer_slot0 = '0;
    phy_spill   = '0;
    phy_slot0   = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        if (cand[s][c].valid && cand[s][c].two_cycle && cand[s][c].slot == LAST_SLOT)
          offer_spill[s] = 1'b1;
        if (cand[s][c].valid && cand[s][c].slot == '0) offer_slot0[s] = 1'b1;
      end
      for (int l = 0; l < NUM_PASS; l++) begin
        if (phy_valid[s][l] && !phy_ca0[s][l][CA_ONE_WORD] && phy_slot[s][l] == LAST_SLOT)
          phy_spill[s] = 1'b1;
        if (phy_valid[s][l] && phy_slot[s][l] == '0) phy_slot0[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_spill_q <= '0;
      phy_spill_q   <= '0;
    end else begin
      offer_spill_q <= offer_spill;
      phy_spill_q   <= phy_spill;
    end
  end

  // HOLD HISTORY
  // The scopes left out in the last three offers come from the gate model that the property set
  // and the order proof use. Its lanes follow offer order, while this checker follows the gate's
  // lane index below, so only the history is taken from it.
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] scope_held;

  /* verilator lint_off PINCONNECTEMPTY */
  tq_gate_model #(
      .HOLD_OFFERS     (HOLD_OFFERS),
      .LAST_RESET_CYCLE(LAST_RESET_CYCLE),
      .COUNT_W         (COUNT_W)
  ) u_model (
      .clk             (clk),
      .rst_n           (rst_n),
      .cand            (cand),
      .outcome         (outcome),
      .reset_offer     (),
      .passed          (),
      .refresh_class   (),
      .scope_held      (scope_held),
      .earlier_left_out(),
      .earlier_passes  (),
      .tenant_rank     (),
      .accept_q        (),
      .valid_q         (),
      .ca0_q           (),
      .ca1_q           (),
      .cs_q            (),
      .slot_q          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // EXPECTED RESPONSES AND PHY LANES
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             accept_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0]             valid_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] ca0_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] ca1_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] cs_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q <= '0;
      valid_q  <= '0;
      ca0_q    <= '0;
      ca1_q    <= '0;
      cs_q     <= '0;
      slot_q   <= '0;
    end else begin
      accept_q <= passed;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int l = 0; l < NUM_PASS; l++) begin
          valid_q[s][l] <= lane[s][l].valid;
          ca0_q[s][l]   <= cand[s][lane[s][l].index].ca0;
          ca1_q[s][l]   <= cand[s][lane[s][l].index].ca1;
          cs_q[s][l]    <= cand[s][lane[s][l].index].rank;
          slot_q[s][l]  <= cand[s][lane[s][l].index].slot;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    // SCHEDULER OBLIGATIONS
    for (genvar c = 1; c < NUM_CAND; c++) begin : g_pair
      for (genvar e = 0; e < c; e++) begin : g_earlier
        a_distinct_banks :
        assert property (@(posedge clk) disable iff (!rst_n || relax_banks)
          !(cand[s][c].valid && cand[s][e].valid && cand[s][c].rank == cand[s][e].rank &&
            |(cand[s][c].scope & cand[s][e].scope)))
        else begin
          failures++;
          $error("candidates %0d and %0d of subchannel %0d share a bank", e, c, s);
        end

        a_ca_free :
        assert property (@(posedge clk) disable iff (!rst_n)
          !(cand[s][c].valid && cand[s][e].valid && |(occupied[s][c] & occupied[s][e])))
        else begin
          failures++;
          $error("candidates %0d and %0d of subchannel %0d overlap on the CA bus", e, c, s);
        end
      end
    end

    a_ca_free_next_offer :
    assert property (@(posedge clk) disable iff (!rst_n) !(offer_spill_q[s] && offer_slot0[s]))
    else begin
      failures++;
      offer_spill_failures++;
      $error("subchannel %0d offers slot 0 under the second word of a slot 7 candidate", s);
    end

    for (genvar c = 0; c < NUM_CAND; c++) begin : g_cand
      a_no_act_after_act :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(is_act[s][c] &&
          act_passed_q[s][cand[s][c].rank][{cand[s][c].bg, cand[s][c].ba}]))
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d activates rank %0d bank %0d again after a pass", c,
               s, cand[s][c].rank, {cand[s][c].bg, cand[s][c].ba});
      end

      // RESET OUTCOMES
      a_quiet_before_offer_one :
      assert property (@(posedge clk) disable iff (!rst_n)
        high_count < COUNT_W'(FIRST_OFFER_CYCLE) |-> !cand[s][c].valid)
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d before offer 1", c, s);
      end

      a_reset_offers :
      assert property (@(posedge clk) disable iff (!rst_n)
        cand[s][c].valid |->
          ((outcome[s][c] == OUT_RESET) == (high_count <= COUNT_W'(LAST_RESET_CYCLE))))
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d: RESET outside offers 1 to 3 or missing", c, s);
      end

      a_no_candidate :
      assert property (@(posedge clk) disable iff (!rst_n)
        !cand[s][c].valid |-> outcome[s][c] == OUT_NONE)
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d has an outcome but no candidate", c, s);
      end

      // HOLDS
      a_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        (cand[s][c].valid && high_count > COUNT_W'(LAST_RESET_CYCLE)) |->
          ((outcome[s][c] == OUT_HELD) == scope_held[s][c]))
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d: HELD does not match the hold history", c, s);
      end

      a_no_held_pass :
      assert property (@(posedge clk) disable iff (!rst_n)
        passed[s][c] |-> !scope_held[s][c])
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d passed with a held scope", c, s);
      end

      // EXEMPT CLASSES
      a_exempt_not_throttled :
      assert property (@(posedge clk) disable iff (!rst_n)
        outcome[s][c] == OUT_THROTTLE |->
          (cand[s][c].cls == CLS_ACT ||
           ((cand[s][c].cls == CLS_RD || cand[s][c].cls == CLS_WR) &&
            !col_exempt[s][cand[s][c].rank])))
      else begin
        failures++;
        $error("exempt candidate %0d of subchannel %0d throttled", c, s);
      end

      // LEAVE-OUTS FOR A CLOSED ENERGY CREDIT
      a_credit_out :
      assert property (@(posedge clk) disable iff (!rst_n)
        credit_out[s][c] ==
          (outcome[s][c] == OUT_THROTTLE && !credit_ok &&
           (cand[s][c].cls == CLS_RD || cand[s][c].cls == CLS_WR ||
            (cand[s][c].cls == CLS_ACT && !min_share_ok[s][cand[s][c].rank]))))
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d: credit_out %0b off its definition", c, s,
               credit_out[s][c]);
      end

      a_other_out :
      assert property (@(posedge clk) disable iff (!rst_n)
        other_out[s][c] == (outcome[s][c] == OUT_THROTTLE && other_refuses[s][c]))
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d: other_out %0b off its definition", c, s,
               other_out[s][c]);
      end

      a_throttle_sorted :
      assert property (@(posedge clk) disable iff (!rst_n)
        outcome[s][c] == OUT_THROTTLE |-> (credit_out[s][c] || other_out[s][c]))
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d: THROTTLE that no permit refused", c, s);
      end

      // TENANT PERMITS
      a_tenant_permit :
      assert property (@(posedge clk) disable iff (!rst_n)
        (outcome[s][c] == OUT_PASS && is_act[s][c] && !min_share_ok[s][cand[s][c].rank]) |->
          COUNT_W'(own_allow[s][c]) >= act_m[s][c])
      else begin
        failures++;
        $error("activate %0d of subchannel %0d passed as activate %0d of tenant %0d, permit %0d",
               c, s, act_m[s][c], cand[s][c].tenant, own_allow[s][c]);
      end

      a_tenant_out :
      assert property (@(posedge clk) disable iff (!rst_n)
        tenant_out[s][c] == (split_applies[s][c] && COUNT_W'(own_allow[s][c]) < act_m[s][c]))
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d: tenant_out %0b off its definition", c, s,
               tenant_out[s][c]);
      end

      a_split_out :
      assert property (@(posedge clk) disable iff (!rst_n)
        split_out[s][c] == (split_applies[s][c] && rest_ok[s][c] &&
                            (COUNT_W'(chan_allow[s]) < act_n[s][c] ||
                             COUNT_W'(own_allow[s][c]) < act_m[s][c])))
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d: split_out %0b off its definition", c, s,
               split_out[s][c]);
      end

      a_split_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
        split_clear[s][c] ==
          (is_act[s][c] &&
           (outcome[s][c] == OUT_TIMING || outcome[s][c] == OUT_RAA ||
            (outcome[s][c] == OUT_THROTTLE &&
             ((emergency && !emer_rank_ok[s][cand[s][c].rank]) ||
              (!min_share_ok[s][cand[s][c].rank] && !rest_ok[s][c]))))))
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d: split_clear %0b off its definition", c, s,
               split_clear[s][c]);
      end

      // STEERING
      a_steer_pass :
      assert property (@(posedge clk) disable iff (!rst_n)
        (outcome[s][c] == OUT_PASS && steer_refuses[s][c]) |->
          min_share_ok[s][cand[s][c].rank])
      else begin
        failures++;
        $error("activate %0d of subchannel %0d passed to a hot bank of rank %0d without a permit",
               c, s, cand[s][c].rank);
      end

      // A tenant or channel permit refuses with the energy credit open as well
      a_split_sorted :
      assert property (@(posedge clk) disable iff (!rst_n)
        (tenant_out[s][c] || split_out[s][c]) |-> other_out[s][c])
      else begin
        failures++;
        $error("candidate %0d of subchannel %0d: tenant or split leave-out without other_out", c,
               s);
      end

      // EVERY PASS ON A LANE
      a_pass_on_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
        passed[s][c] |->
          ((lane[s][0].valid && lane[s][0].index == CAND_W'(c)) ||
           (lane[s][1].valid && lane[s][1].index == CAND_W'(c))))
      else begin
        failures++;
        $error("passed candidate %0d of subchannel %0d is on no lane", c, s);
      end
    end

    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      logic hot_passed;
      logic steer_out;

      always_comb begin
        hot_passed = 1'b0;
        steer_out  = 1'b0;
        for (int c = 0; c < NUM_CAND; c++) begin
          if (cand[s][c].rank == RANK_W'(r) && hot_hit[s][c]) begin
            if (passed[s][c]) hot_passed = 1'b1;
            if (outcome[s][c] == OUT_THROTTLE && !steer_permit[s][r] && !min_share_ok[s][r])
              steer_out = 1'b1;
          end
        end
      end

      a_hot_pass :
      assert property (@(posedge clk) disable iff (!rst_n) hot_pass[s][r] == hot_passed)
      else begin
        failures++;
        $error("rank %0d of subchannel %0d: hot_pass %0b off its definition", r, s, hot_pass[s][r]);
      end

      a_steered :
      assert property (@(posedge clk) disable iff (!rst_n) steered[s][r] == steer_out)
      else begin
        failures++;
        $error("rank %0d of subchannel %0d: steered %0b off its definition", r, s, steered[s][r]);
      end
    end

    // WIDTH AND ORDER
    a_two_passes :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(passed[s]) <= NUM_PASS)
    else begin
      failures++;
      $error("more than two passes in subchannel %0d", s);
    end

    a_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane[s][1].valid |-> (lane[s][0].valid && lane[s][0].index < lane[s][1].index))
    else begin
      failures++;
      $error("lanes of subchannel %0d out of offer order", s);
    end

    a_phy_ca_free_next_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) !(phy_spill_q[s] && phy_slot0[s]))
    else begin
      failures++;
      phy_spill_failures++;
      $error("PHY lanes of subchannel %0d use slot 0 under the second word of a slot 7 command", s);
    end

    a_accept :
    assert property (@(posedge clk) disable iff (!rst_n) sched_accept[s] == accept_q[s])
    else begin
      failures++;
      $error("responses of subchannel %0d differ from the passes", s);
    end

    for (genvar l = 0; l < NUM_PASS; l++) begin : g_lane
      // An activate, read or write passes a closed energy credit only when exempt, forced or
      // (an activate) under the minimum share of its rank
      a_credit_closed :
      assert property (@(posedge clk) disable iff (!rst_n)
        (lane[s][l].valid && !credit_ok &&
         (lane[s][l].cls == CLS_ACT || lane[s][l].cls == CLS_RD || lane[s][l].cls == CLS_WR)) |->
          (lane[s][l].exempt || lane[s][l].forced ||
           (lane[s][l].cls == CLS_ACT && min_share_ok[s][lane[s][l].rank])))
      else begin
        failures++;
        $error("lane %0d of subchannel %0d passed a closed energy credit", l, s);
      end

      a_lane_passed :
      assert property (@(posedge clk) disable iff (!rst_n)
        lane[s][l].valid |->
          (passed[s][lane[s][l].index] &&
           lane[s][l].forced == (outcome[s][lane[s][l].index] == OUT_PASS_FORCED)))
      else begin
        failures++;
        $error("lane %0d of subchannel %0d carries a candidate that did not pass", l, s);
      end

      a_lane_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
        lane[s][l].valid |->
          (lane[s][l].cls == cand[s][lane[s][l].index].cls &&
           lane[s][l].rank == cand[s][lane[s][l].index].rank &&
           lane[s][l].bg == cand[s][lane[s][l].index].bg &&
           lane[s][l].ba == cand[s][lane[s][l].index].ba &&
           lane[s][l].slot == cand[s][lane[s][l].index].slot &&
           lane[s][l].tenant == cand[s][lane[s][l].index].tenant))
      else begin
        failures++;
        $error("lane %0d of subchannel %0d differs from its candidate", l, s);
      end

      a_phy :
      assert property (@(posedge clk) disable iff (!rst_n)
        phy_valid[s][l] == valid_q[s][l] &&
        (!valid_q[s][l] || (phy_ca0[s][l] == ca0_q[s][l] && phy_ca1[s][l] == ca1_q[s][l] &&
                            phy_cs[s][l] == cs_q[s][l] && phy_slot[s][l] == slot_q[s][l])))
      else begin
        failures++;
        $error("PHY lane %0d of subchannel %0d differs from the passed candidate", l, s);
      end
    end
  end

endmodule
