// Order, width, tenant and steering permits and refresh passes of the gate, as in the proofs.
module tq_formal_props_gate
  import tq_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input cand_t    [NUM_SUBCH-1:0][   NUM_CAND-1:0]              cand,
    input outcome_e [NUM_SUBCH-1:0][   NUM_CAND-1:0]              outcome,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0]              min_share_ok,
    input logic     [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0] tenant_allow,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0]              steer_permit,
    input logic     [NUM_SUBCH-1:0][  NUM_RANKS-1:0][NUM_BANKS-1:0] hot,
    input logic     [NUM_SUBCH-1:0][   NUM_CAND-1:0]              sched_accept,
    input logic     [NUM_SUBCH-1:0][   NUM_PASS-1:0]              phy_valid,
    input logic     [NUM_SUBCH-1:0][   NUM_PASS-1:0][   CA_W-1:0] phy_ca0,
    input logic     [NUM_SUBCH-1:0][   NUM_PASS-1:0][   CA_W-1:0] phy_ca1,
    input logic     [NUM_SUBCH-1:0][   NUM_PASS-1:0][ RANK_W-1:0] phy_cs,
    input logic     [NUM_SUBCH-1:0][   NUM_PASS-1:0][ SLOT_W-1:0] phy_slot
);

  localparam int unsigned HOLD_OFFERS = 3;
  localparam int unsigned LAST_RESET_CYCLE = 4;  // offer 3 is decided 4 cycles after reset
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned PASS_COUNT_W = $clog2(NUM_CAND + 1);

  // Failures are counted for testbenches that run on past the first one
  int unsigned failures = 0;

  // CYCLES SINCE RESET
  logic [COUNT_W-1:0] high_count;
  logic               reset_offer;

  always_ff @(posedge clk) begin
    if (!rst_n) high_count <= '0;
    else if (high_count != '1) high_count <= high_count + 1'b1;
  end

  assign reset_offer = high_count <= COUNT_W'(LAST_RESET_CYCLE);

  // PASSES
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] passed;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] refresh_class;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        passed[s][c] = outcome[s][c] == OUT_PASS || outcome[s][c] == OUT_PASS_FORCED;
        refresh_class[s][c] = cand[s][c].cls inside {CLS_REF_AB, CLS_REF_SB, CLS_RFM_AB,
                                                     CLS_RFM_SB, CLS_PRE_PB, CLS_PRE_SB,
                                                     CLS_PRE_AB};
      end
    end
  end

  // LEAVE-OUTS OF THE LAST THREE OFFERS
  logic [NUM_SUBCH-1:0][HOLD_OFFERS-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] left_out;
  logic [NUM_SUBCH-1:0][  NUM_RANKS-1:0][NUM_BANKS-1:0]                held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_out <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        logic [NUM_RANKS-1:0][NUM_BANKS-1:0] offer_left_out;
        offer_left_out = '0;
        for (int c = 0; c < NUM_CAND; c++) begin
          if (cand[s][c].valid && !passed[s][c]) offer_left_out[cand[s][c].rank] |= cand[s][c].scope;
        end
        for (int k = HOLD_OFFERS - 1; k > 0; k--) left_out[s][k] <= left_out[s][k-1];
        left_out[s][0] <= offer_left_out;
      end
    end
  end

  always_comb begin
    held = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int k = 0; k < HOLD_OFFERS; k++) held[s] |= left_out[s][k];
    end
  end

  // EARLIER CANDIDATES OF THE OFFER
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   earlier_left_out;  // overlapping scope
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][PASS_COUNT_W-1:0] earlier_passes;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   scope_held;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][PASS_COUNT_W-1:0] tenant_rank;  // m of an activate

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        earlier_left_out[s][c] = 1'b0;
        earlier_passes[s][c]   = '0;
        tenant_rank[s][c]      = PASS_COUNT_W'(1);
        scope_held[s][c]       = |(held[s][cand[s][c].rank] & cand[s][c].scope);
        for (int e = 0; e < c; e++) begin
          if (cand[s][e].valid && !passed[s][e] && cand[s][e].rank == cand[s][c].rank &&
              |(cand[s][e].scope & cand[s][c].scope))
            earlier_left_out[s][c] = 1'b1;
          if (passed[s][e]) earlier_passes[s][c]++;
          if (passed[s][e] && cand[s][e].cls == CLS_ACT && cand[s][e].tenant == cand[s][c].tenant)
            tenant_rank[s][c]++;
        end
      end
    end
  end

  // EXPECTED PORTS
  // The passes of each decision in offer order, registered like the PHY lanes.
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
        valid_q[s] <= '0;
        for (int c = 0; c < NUM_CAND; c++) begin
          for (int l = 0; l < NUM_PASS; l++) begin
            if (passed[s][c] && earlier_passes[s][c] == PASS_COUNT_W'(l)) begin
              valid_q[s][l] <= 1'b1;
              ca0_q[s][l]   <= cand[s][c].ca0;
              ca1_q[s][l]   <= cand[s][c].ca1;
              cs_q[s][l]    <= cand[s][c].rank;
              slot_q[s][l]  <= cand[s][c].slot;
            end
          end
        end
      end
    end
  end

  // ASSERTIONS
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> (sched_accept == '0 && phy_valid == '0))
  else begin
    failures++;
    $error("gate response or PHY lane in reset");
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    a_two_passes :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(passed[s]) <= NUM_PASS)
    else begin
      failures++;
      $error("subchannel %0d: more than two passes", s);
    end

    a_responses :
    assert property (@(posedge clk) disable iff (!rst_n) sched_accept[s] == accept_q[s])
    else begin
      failures++;
      $error("subchannel %0d: responses are not the passes of the last decision", s);
    end

    for (genvar l = 0; l < NUM_PASS; l++) begin : g_lane
      a_lane_is_pass :
      assert property (@(posedge clk) disable iff (!rst_n)
        phy_valid[s][l] == valid_q[s][l] &&
        (!valid_q[s][l] || (phy_ca0[s][l] == ca0_q[s][l] && phy_ca1[s][l] == ca1_q[s][l] &&
                            phy_cs[s][l] == cs_q[s][l] && phy_slot[s][l] == slot_q[s][l])))
      else begin
        failures++;
        $error("subchannel %0d PHY lane %0d: not pass %0d of the last decision", s, l, l);
      end
    end

    for (genvar c = 0; c < NUM_CAND; c++) begin : g_cand
      a_pass_is_valid :
      assert property (@(posedge clk) disable iff (!rst_n) passed[s][c] |-> cand[s][c].valid)
      else begin
        failures++;
        $error("subchannel %0d candidate %0d: pass with no candidate", s, c);
      end

      a_no_pass_in_reset_offers :
      assert property (@(posedge clk) disable iff (!rst_n) reset_offer |-> !passed[s][c])
      else begin
        failures++;
        $error("subchannel %0d candidate %0d: pass in offers 1 to 3", s, c);
      end

      a_no_pass_over_hold :
      assert property (@(posedge clk) disable iff (!rst_n) passed[s][c] |-> !scope_held[s][c])
      else begin
        failures++;
        $error("subchannel %0d candidate %0d: pass over a leave-out of the last three offers",
               s, c);
      end

      a_no_pass_over_earlier :
      assert property (@(posedge clk) disable iff (!rst_n)
        passed[s][c] |-> !earlier_left_out[s][c])
      else begin
        failures++;
        $error("subchannel %0d candidate %0d: pass over an earlier leave-out of the offer", s, c);
      end

      a_tenant_permit :
      assert property (@(posedge clk) disable iff (!rst_n)
        (outcome[s][c] == OUT_PASS && cand[s][c].cls == CLS_ACT &&
         !min_share_ok[s][cand[s][c].rank]) |->
          PASS_COUNT_W'(tenant_allow[s][cand[s][c].tenant]) >= tenant_rank[s][c])
      else begin
        failures++;
        $error("subchannel %0d candidate %0d: activate past its tenant permit", s, c);
      end

      a_steer_permit :
      assert property (@(posedge clk) disable iff (!rst_n)
        (passed[s][c] && cand[s][c].cls == CLS_ACT && !steer_permit[s][cand[s][c].rank] &&
         |(hot[s][cand[s][c].rank] & cand[s][c].scope)) |->
          (min_share_ok[s][cand[s][c].rank] || outcome[s][c] == OUT_PASS_FORCED))
      else begin
        failures++;
        $error("subchannel %0d candidate %0d: hot activate past a closed steering permit", s, c);
      end

      // Refresh, refresh management and precharge are never throttled
      a_refresh_passes :
      assert property (@(posedge clk) disable iff (!rst_n)
        (cand[s][c].valid && refresh_class[s][c] && !reset_offer && !scope_held[s][c] &&
         !earlier_left_out[s][c] && earlier_passes[s][c] < PASS_COUNT_W'(NUM_PASS)) |->
          passed[s][c])
      else begin
        failures++;
        $error("subchannel %0d candidate %0d: refresh-class candidate left out", s, c);
      end
    end
  end

endmodule
