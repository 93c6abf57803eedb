// Command gate: passes up to two eligible candidates per subchannel in stage C2.
module tq_gate
  import tq_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
           tq_cfg_if.unit                                               cfg_if,
           tq_cand_if.unit                                              cand_if,
           tq_faw_if.gate                                               faw_if,
           tq_budget_if.gate                                            budget_if,
           tq_cas_if.gate                                               cas_if,
           tq_ref_if.gate                                               ref_if,
           tq_therm_if.unit                                             therm_if,
           tq_ecredit_if.gate                                           ecredit_if,
           tq_tenant_if.gate                                            tenant_if,
           tq_rh_if.gate                                                rh_if,
           tq_issue_if.gate                                             issue_if,
    output logic              [NUM_SUBCH-1:0][NUM_CAND-1:0]             sched_accept,
    output logic              [NUM_SUBCH-1:0][NUM_PASS-1:0]             phy_valid,
    output logic              [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca0,
    output logic              [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca1,
    output logic              [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] phy_cs,
    output logic              [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] phy_slot
);

  // Two cycles before offer 1 reaches C2, then offers 1 to 3
  localparam int unsigned STARTUP_CYCLES = 5;
  localparam int unsigned STARTUP_W = $clog2(STARTUP_CYCLES + 1);
  localparam int unsigned STARVE_EPOCH_W = BOUND_W - 2;

  // INPUTS
  cand_t [NUM_SUBCH-1:0][ NUM_CAND-1:0] cand;
  logic  [NUM_SUBCH-1:0][NUM_RANKS-1:0] col_exempt;

  assign cand       = cand_if.cand;
  assign col_exempt = ref_if.col_exempt;

  // OFFERS 1 TO 3 AFTER RESET
  logic [STARTUP_W-1:0] startup_count;
  logic                 reset_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) startup_count <= '0;
    else if (startup_count != STARTUP_W'(STARTUP_CYCLES)) startup_count <= startup_count + 1'b1;
  end

  assign reset_phase = !rst_n || startup_count != STARTUP_W'(STARTUP_CYCLES);

  // EPOCHS OF THE STARVATION GUARD
  // A shorter STARVE_BOUND committed while the counter is past the new length ticks at once.
  logic [STARVE_EPOCH_W-1:0] epoch_count;
  logic [STARVE_EPOCH_W-1:0] epoch_len;
  logic                      epoch_tick;

  assign epoch_len  = (cfg_if.cfg.starve_bound[BOUND_W-1:2] == '0) ? STARVE_EPOCH_W'(1) :
                      cfg_if.cfg.starve_bound[BOUND_W-1:2];
  assign epoch_tick = {1'b0, epoch_count} + 1'b1 >= {1'b0, epoch_len};

  always_ff @(posedge clk) begin
    if (!rst_n) epoch_count <= '0;
    else if (epoch_tick) epoch_count <= '0;
    else epoch_count <= epoch_count + 1'b1;
  end

  // DECISION PER SUBCHANNEL
  outcome_e [NUM_SUBCH-1:0][ NUM_CAND-1:0]                outcome;
  issue_t   [NUM_SUBCH-1:0][ NUM_PASS-1:0]                lane;
  logic     [NUM_SUBCH-1:0][ NUM_PASS-1:0][     CA_W-1:0] lane_ca0;
  logic     [NUM_SUBCH-1:0][ NUM_PASS-1:0][     CA_W-1:0] lane_ca1;
  logic     [NUM_SUBCH-1:0][ NUM_CAND-1:0]                pass;
  logic     [NUM_SUBCH-1:0][ NUM_CAND-1:0]                throttle;
  logic     [NUM_SUBCH-1:0][ NUM_CAND-1:0]                tracked;
  logic     [NUM_SUBCH-1:0][ NUM_CAND-1:0]                leave_out;
  logic     [NUM_SUBCH-1:0][ NUM_CAND-1:0]                clear_age;
  logic     [NUM_SUBCH-1:0][ NUM_CAND-1:0]                cand_valid;
  logic     [NUM_SUBCH-1:0][ NUM_CAND-1:0][   RANK_W-1:0] cand_rank;
  logic     [NUM_SUBCH-1:0][ NUM_CAND-1:0][NUM_BANKS-1:0] cand_scope;
  logic     [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] held;
  logic     [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] expired;

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar c = 0; c < NUM_CAND; c++) begin : g_cand
      assign cand_valid[s][c] = cand[s][c].valid;
      assign cand_rank[s][c]  = cand[s][c].rank;
      assign cand_scope[s][c] = cand[s][c].scope;
      assign leave_out[s][c]  = cand[s][c].valid && !pass[s][c];
      assign clear_age[s][c]  = pass[s][c] && tracked[s][c];
    end

    tq_gate_pick u_pick (
        .cand         (cand[s]),
        .reset_phase  (reset_phase),
        .held         (held[s]),
        .expired      (expired[s]),
        .first_slot   (faw_if.first_slot[s]),
        .rank_ok      (budget_if.rank_ok[s]),
        .min_share_ok (budget_if.min_share_ok[s]),
        .subch_allow  (budget_if.subch_allow[s]),
        .chan_allow   (budget_if.chan_allow[s]),
        .emer_rank_ok (budget_if.emer_rank_ok[s]),
        .rd_allow     (cas_if.rd_allow[s]),
        .wr_allow     (cas_if.wr_allow[s]),
        .emer_rd_allow(cas_if.emer_rd_allow[s]),
        .emer_wr_allow(cas_if.emer_wr_allow[s]),
        .credit_ok    (ecredit_if.permit),
        .tenant_allow (tenant_if.allow[s]),
        .col_exempt   (col_exempt[s]),
        .act_block    (ref_if.act_block[s]),
        .hot          (ref_if.hot[s]),
        .steer_permit (rh_if.permit[s]),
        .emergency    (therm_if.emergency),
        .outcome      (outcome[s]),
        .pass         (pass[s]),
        .throttle     (throttle[s]),
        .tracked      (tracked[s]),
        .lane         (lane[s]),
        .lane_ca0     (lane_ca0[s]),
        .lane_ca1     (lane_ca1[s]),
        .stalled      (issue_if.stalled[s]),
        .offered      (issue_if.offered[s]),
        .withheld     (issue_if.withheld[s]),
        .charged      (issue_if.charged[s]),
        .credit_out   (issue_if.credit_out[s]),
        .other_out    (issue_if.other_out[s]),
        .tenant_out   (issue_if.tenant_out[s]),
        .split_out    (issue_if.split_out[s]),
        .split_clear  (issue_if.split_clear[s]),
        .hot_pass     (issue_if.hot_pass[s]),
        .steered      (issue_if.steered[s])
    );

    tq_gate_hold u_hold (
        .clk      (clk),
        .rst_n    (rst_n),
        .leave_out(leave_out[s]),
        .rank     (cand_rank[s]),
        .scope    (cand_scope[s]),
        .held     (held[s])
    );

    tq_gate_starve u_starve (
        .clk    (clk),
        .rst_n  (rst_n),
        .tick   (epoch_tick),
        .clear  (clear_age[s]),
        .start  (throttle[s]),
        .offer  (cand_valid[s]),
        .rank   (cand_rank[s]),
        .scope  (cand_scope[s]),
        .expired(expired[s])
    );
  end

  assign issue_if.lane    = lane;
  assign issue_if.outcome = outcome;

  // RESPONSES AND PHY LANES
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             accept_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0]             phy_valid_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca0_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca1_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] phy_cs_q;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] phy_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q    <= '0;
      phy_valid_q <= '0;
      phy_ca0_q   <= '0;
      phy_ca1_q   <= '0;
      phy_cs_q    <= '0;
      phy_slot_q  <= '0;
    end else begin
      accept_q  <= pass;
      phy_ca0_q <= lane_ca0;
      phy_ca1_q <= lane_ca1;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int l = 0; l < NUM_PASS; l++) begin
          phy_valid_q[s][l] <= lane[s][l].valid;
          phy_cs_q[s][l]    <= lane[s][l].rank;
          phy_slot_q[s][l]  <= lane[s][l].slot;
        end
      end
    end
  end

  // The synchronous reset clears these registers only at the end of the first reset cycle, so
  // rst_n also forces them to 0 to keep the ports quiet for the whole reset.
  assign sched_accept = rst_n ? accept_q : '0;
  assign phy_valid    = rst_n ? phy_valid_q : '0;
  assign phy_ca0      = rst_n ? phy_ca0_q : '0;
  assign phy_ca1      = rst_n ? phy_ca1_q : '0;
  assign phy_cs       = rst_n ? phy_cs_q : '0;
  assign phy_slot     = rst_n ? phy_slot_q : '0;

  // The stamp and the rest of the configuration are used elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{cand_if.now, cfg_if.commit, cfg_if.bucket_end, cfg_if.window_end,
                           cfg_if.period_end, cfg_if.bucket, cfg_if.cfg.starve_bound[1:0],
                           therm_if.emergency_rise, therm_if.step, therm_if.step_change,
                           therm_if.pd_req};

endmodule
