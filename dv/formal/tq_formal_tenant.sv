// Formal harness of the tenant activate budget: tap, activate budget, tenant budget and gate.
module tq_formal_tenant
  import tq_pkg::*;
#(
    parameter int unsigned MAX_BUCKET_LEN = 256,  // longest bucket, in cycles
    parameter int unsigned PROOF = 0  // 0 permits and step, 1 reach of a tight step
) (
    input logic                clk,
    input logic                rst_n,
    input logic [TENANT_W-1:0] tenant,  // tenant under proof, held from the first cycle

    // Scheduler offers
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                  sched_valid,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][       CA_W-1:0] sched_ca0,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][       CA_W-1:0] sched_ca1,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][     RANK_W-1:0] sched_cs,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][     SLOT_W-1:0] sched_slot,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] sched_class,

    // Thermal emergency and the ramped limits of the loop
    input logic                                                     emergency,
    input logic [  NUM_SUBCH-1:0][  NUM_RANKS-1:0][ACT_LIMIT_W-1:0] rank_act_limit,
    input logic [  NUM_SUBCH-1:0][ACT_LIMIT_W-1:0]                  subch_act_limit,
    input logic [ACT_LIMIT_W-1:0]                                   chan_act_limit,

    // Free timebase and commits
    input logic bucket_end,
    input logic window_end,
    input logic period_end,
    input logic commit_request,
    input cfg_t commit_value
);

  localparam int unsigned MAX_ADD = NUM_SUBCH * NUM_PASS;  // activates of one tenant per cycle
  localparam int unsigned ADD_W = $clog2(MAX_ADD + 1);
  localparam int unsigned ROOM_W = ACT_LIMIT_W + 1;

  localparam int unsigned PROOF_STEP = 0;
  localparam int unsigned PROOF_REACH = 1;

  // ACTIVE REGISTERS
  tq_cfg_if cfg_if ();
  logic     started;

  tq_formal_cfg #(
      .BUDGET        (1'b1),
      .MAX_BUCKET_LEN(MAX_BUCKET_LEN)
  ) u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .bucket_end    (bucket_end),
      .window_end    (window_end),
      .period_end    (period_end),
      .commit_request(commit_request),
      .commit_value  (commit_value),
      .started       (started),
      .bucket_age    (),
      .cfg_if        (cfg_if)
  );

  // DECISION PARTITION
  // tenant.sby cuts the tFAW tracker, the refresh guard, the CAS limiter, the energy credit and
  // the steering unit inside u_decide, so the gate takes their permits and the hot mask free in
  // every cycle. The telemetry feeds only the refresh guard and is left undriven.
  tq_telem_if telem_if ();
  tq_therm_if therm_if ();
  tq_limit_if limit_if ();
  tq_ecredit_if ecredit_if ();
  tq_cand_if cand_if ();
  tq_issue_if issue_if ();
  tq_ref_if ref_if ();
  tq_tenant_if tenant_if ();
  tq_rh_if rh_if ();

  always_comb begin
    therm_if.emergency       = emergency;
    therm_if.emergency_rise  = 1'b0;
    therm_if.step            = '0;
    therm_if.step_change     = '0;
    therm_if.pd_req          = '0;

    limit_if.rank_act_limit  = rank_act_limit;
    limit_if.subch_act_limit = subch_act_limit;
    limit_if.chan_act_limit  = chan_act_limit;
    limit_if.rd_rate         = '0;
    limit_if.wr_rate         = '0;

    ecredit_if.in_force      = 1'b0;
    ecredit_if.refill        = '0;
  end

  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             sched_accept;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0]             phy_valid;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca0;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca1;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] phy_cs;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] phy_slot;

  tq_decide u_decide (
      .clk           (clk),
      .rst_n         (rst_n),
      .sched_valid_i (sched_valid),
      .sched_ca0_i   (sched_ca0),
      .sched_ca1_i   (sched_ca1),
      .sched_cs_i    (sched_cs),
      .sched_slot_i  (sched_slot),
      .sched_class_i (sched_class),
      .sched_accept_o(sched_accept),
      .phy_valid_o   (phy_valid),
      .phy_ca0_o     (phy_ca0),
      .phy_ca1_o     (phy_ca1),
      .phy_cs_o      (phy_cs),
      .phy_slot_o    (phy_slot),
      .cfg_if        (cfg_if),
      .telem_if      (telem_if),
      .therm_if      (therm_if),
      .limit_if      (limit_if),
      .ecredit_out   (ecredit_if),
      .cand_out      (cand_if),
      .issue_out     (issue_if),
      .ref_out       (ref_if),
      .tenant_out    (tenant_if),
      .rh_out        (rh_if)
  );

  // ACTIVATES OF THE TENANT ON THE ISSUE BUS
  // A plain pass is neither forced nor under its rank's minimum share. The rank is matched with
  // constant indices only.
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0] share;
  logic [ADD_W-1:0]                   plain;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        share[s][l] = 1'b0;
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (issue_if.lane[s][l].rank == RANK_W'(r))
            share[s][l] = u_decide.budget_if.min_share_ok[s][r];
        end
      end
    end
  end

  tq_formal_tenant_count u_count (
      .tenant (tenant),
      .lane   (issue_if.lane),
      .share  (share),
      .charged(),
      .plain  (plain)
  );

  // RAMPED LIMIT AND HEADROOM OF THE TENANT
  logic                    was_high;
  logic [ ACT_LIMIT_W-1:0] limit_q;
  logic                    bound_q;
  logic [TENANT_SUM_W-1:0] window_sum;
  logic [      ROOM_W-1:0] room;
  logic [             2:0] head;  // room clamped to 4

  tq_formal_tenant_room u_room (
      .clk       (clk),
      .rst_n     (rst_n),
      .started   (started),
      .tenant    (tenant),
      .cfg       (cfg_if.cfg),
      .limits    (u_decide.u_tenant.limit),
      .sums      (tenant_if.sum),
      .was_high  (was_high),
      .limit_q   (limit_q),
      .bound_q   (bound_q),
      .window_sum(window_sum),
      .room      (room)
  );

  assign head = (room >= ROOM_W'(MAX_ADD)) ? 3'(MAX_ADD) : room[2:0];

  logic [ALLOW_W:0] allow_sum;

  assign allow_sum = (ALLOW_W + 1)'(tenant_if.allow[0][tenant]) +
                     (ALLOW_W + 1)'(tenant_if.allow[1][tenant]);

  // PERMITS AND STEP
  // The two subchannels' permits of the tenant never add up to more than its headroom, and both
  // are 2 while it is unbound. The plain passes of a cycle never take the window sum above the
  // limit behind the permits: plain(t + 1) <= max(0, L(t) - S(t)).
  if (PROOF == PROOF_STEP) begin : g_step
    always_comb begin
      if (rst_n && was_high) begin
        if (bound_q) begin
          assert (allow_sum <= (ALLOW_W + 1)'(head));
          assert (ROOM_W'(plain) <= room);
        end else begin
          assert (tenant_if.allow[0][tenant] == ALLOW_W'(NUM_PASS));
          assert (tenant_if.allow[1][tenant] == ALLOW_W'(NUM_PASS));
        end
      end
    end
  end

  // REACH
  // Fails once a plain pass takes the window sum exactly to the limit, which needs a commit
  if (PROOF == PROOF_REACH) begin : g_reach
    always_comb begin
      if (rst_n && was_high && bound_q && plain != '0) assert (ROOM_W'(plain) != room);
    end
  end

endmodule
