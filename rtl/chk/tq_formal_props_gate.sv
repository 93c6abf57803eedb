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

  localparam int unsigned PASS_COUNT_W = $clog2(NUM_CAND + 1);

  // Failures are counted for testbenches that run on past the first one
  int unsigned failures = 0;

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

  tq_gate_model u_model (
      .clk             (clk),
      .rst_n           (rst_n),
      .cand            (cand),
      .outcome         (outcome),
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
