// Formal harness of the tenant activate budget: tap, activate budget, tenant budget and gate.
module tq_formal_tenant
  import tq_pkg::*;
  import tq_csr_pkg::CFG_RESET;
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

    // Permits of the other throttles and guards
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][   NUM_BG-1:0][FIRST_SLOT_W-1:0] first_slot,
    input logic [NUM_SUBCH-1:0][  ALLOW_W-1:0]                                  rd_allow,
    input logic [NUM_SUBCH-1:0][  ALLOW_W-1:0]                                  wr_allow,
    input logic [NUM_SUBCH-1:0][  ALLOW_W-1:0]                                  emer_rd_allow,
    input logic [NUM_SUBCH-1:0][  ALLOW_W-1:0]                                  emer_wr_allow,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                                  col_exempt,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]                   act_block,
    input logic                                                                 emergency,
    input logic                                                                 credit_permit,

    // Ramped limits of the loop
    input logic [  NUM_SUBCH-1:0][  NUM_RANKS-1:0][ACT_LIMIT_W-1:0] rank_act_limit,
    input logic [  NUM_SUBCH-1:0][ACT_LIMIT_W-1:0]                  subch_act_limit,
    input logic [ACT_LIMIT_W-1:0]                                   chan_act_limit,

    // Free timebase and commits
    input logic                   bucket_end,
    input logic                   window_end,
    input logic                   period_end,
    input logic                   commit_request,
    input logic [     DIST_W-1:0] tfaw,
    input logic [     DIST_W-1:0] trrd_s,
    input logic [     DIST_W-1:0] trrd_l,
    input logic [    BOUND_W-1:0] starve_bound,
    input logic [    TREFI_W-1:0] trefi,
    input logic [REF_LIMIT_W-1:0] postpone_limit,
    input logic [REF_LIMIT_W-1:0] pullin_limit,
    input logic [  TIMEOUT_W-1:0] pullin_timeout,
    input logic [      RAA_W-1:0] raaimt,
    input logic [      RAA_W-1:0] raammt,
    input logic [      RAA_W-1:0] raa_ref_dec,
    input logic [     TEMP_W-1:0] temp_high,

    // Budget fields a commit may bring
    input logic [      NUM_MODES-1:0]                  mode,
    input logic [   BUCKET_LEN_W-1:0]                  bucket_len,
    input logic [    ACT_LIMIT_W-1:0]                  ramp_act,
    input logic [    ACT_LIMIT_W-1:0]                  min_share,
    input logic [    ACT_LIMIT_W-1:0]                  emer_act_limit,
    input logic [NUM_REQ_CLASSES-1:0][   TENANT_W-1:0] tenant_map,
    input logic [    NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] tenant_act_limit
);

  localparam int unsigned AGE_W = $clog2(MAX_BUCKET_LEN);
  localparam int unsigned MAX_ADD = NUM_SUBCH * NUM_PASS;  // activates of one tenant per cycle
  localparam int unsigned ADD_W = $clog2(MAX_ADD + 1);
  localparam int unsigned SUM_W = TENANT_SUM_W;
  localparam int unsigned ROOM_W = ACT_LIMIT_W + 1;

  localparam int unsigned PROOF_STEP = 0;
  localparam int unsigned PROOF_REACH = 1;

  // Sanitized ranges: BUCKET_LEN 4 to 256, RAMP.ACT_STEP 1 or more, and a tenant limit from 1 to
  // 4C, which is never above 4 x 16 x 256
  localparam logic [BUCKET_LEN_W-1:0] BUCKET_LEN_MIN = 4;
  localparam logic [BUCKET_LEN_W-1:0] BUCKET_LEN_MAX = 256;
  localparam logic [ACT_LIMIT_W-1:0] TENANT_LIMIT_MAX = 16384;

  // INITIAL RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // TENANT UNDER PROOF
  // Chosen freely and then held, so one proof covers every tenant of the build
  logic [TENANT_W-1:0] tenant_q;

  always_ff @(posedge clk) tenant_q <= tenant;

  always_comb begin
    assume (32'(tenant) < NUM_TENANTS);
    if (started) assume (tenant == tenant_q);
  end

  // BUCKETS OF AT MOST MAX_BUCKET_LEN CYCLES
  // Bucket ends stay free otherwise, so every BUCKET_LEN and every commit of it is covered. The
  // unit's bucket counts are sized for 256 cycles.
  logic [AGE_W-1:0] bucket_age;

  always_ff @(posedge clk) begin
    if (!rst_n || bucket_end) bucket_age <= '0;
    else bucket_age <= bucket_age + 1'b1;
  end

  always_comb begin
    if (rst_n && bucket_age == AGE_W'(MAX_BUCKET_LEN - 1)) assume (bucket_end);
  end

  // ACTIVE REGISTERS
  tq_cfg_if base_if ();
  tq_cfg_if cfg_if ();

  tq_formal_cfg u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .bucket_end    (bucket_end),
      .window_end    (window_end),
      .period_end    (period_end),
      .commit_request(commit_request),
      .tfaw          (tfaw),
      .trrd_s        (trrd_s),
      .trrd_l        (trrd_l),
      .starve_bound  (starve_bound),
      .trefi         (trefi),
      .postpone_limit(postpone_limit),
      .pullin_limit  (pullin_limit),
      .pullin_timeout(pullin_timeout),
      .raaimt        (raaimt),
      .raammt        (raammt),
      .raa_ref_dec   (raa_ref_dec),
      .temp_high     (temp_high),
      .cfg_if        (base_if)
  );

  // The budget fields are committed here with the same pulse, and replace those of tq_formal_cfg
  cfg_t budget_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_cfg <= CFG_RESET;
    end else if (base_if.commit) begin
      budget_cfg.mode             <= mode;
      budget_cfg.bucket_len       <= bucket_len;
      budget_cfg.ramp_act         <= ramp_act;
      budget_cfg.min_share        <= min_share;
      budget_cfg.emer_act_limit   <= emer_act_limit;
      budget_cfg.tenant_map       <= tenant_map;
      budget_cfg.tenant_act_limit <= tenant_act_limit;
    end
  end

  always_comb begin
    assume (budget_cfg.bucket_len >= BUCKET_LEN_MIN && budget_cfg.bucket_len <= BUCKET_LEN_MAX);
    assume (budget_cfg.ramp_act != '0);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      assume (budget_cfg.tenant_act_limit[t] != '0);
      assume (budget_cfg.tenant_act_limit[t] <= TENANT_LIMIT_MAX);
    end
  end

  always_comb begin
    cfg_if.cfg                  = base_if.cfg;
    cfg_if.cfg.mode             = budget_cfg.mode;
    cfg_if.cfg.bucket_len       = budget_cfg.bucket_len;
    cfg_if.cfg.ramp_act         = budget_cfg.ramp_act;
    cfg_if.cfg.min_share        = budget_cfg.min_share;
    cfg_if.cfg.emer_act_limit   = budget_cfg.emer_act_limit;
    cfg_if.cfg.tenant_map       = budget_cfg.tenant_map;
    cfg_if.cfg.tenant_act_limit = budget_cfg.tenant_act_limit;
    cfg_if.commit               = base_if.commit;
    cfg_if.bucket_end           = base_if.bucket_end;
    cfg_if.window_end           = base_if.window_end;
    cfg_if.period_end           = base_if.period_end;
    cfg_if.bucket               = base_if.bucket;
  end

  // UNITS
  tq_cand_if cand_if ();
  tq_issue_if issue_if ();
  tq_faw_if faw_if ();
  tq_budget_if budget_if ();
  tq_cas_if cas_if ();
  tq_ref_if ref_if ();
  tq_therm_if therm_if ();
  tq_ecredit_if ecredit_if ();
  tq_limit_if limit_if ();
  tq_tenant_if tenant_if ();

  always_comb begin
    faw_if.first_slot        = first_slot;

    cas_if.rd_allow          = rd_allow;
    cas_if.wr_allow          = wr_allow;
    cas_if.emer_rd_allow     = emer_rd_allow;
    cas_if.emer_wr_allow     = emer_wr_allow;

    ref_if.col_exempt        = col_exempt;
    ref_if.act_block         = act_block;
    ref_if.pullin            = '0;
    ref_if.urgent            = '0;
    ref_if.rfm_req           = '0;

    therm_if.emergency       = emergency;
    therm_if.emergency_rise  = 1'b0;
    therm_if.step            = '0;
    therm_if.step_change     = '0;
    therm_if.pd_req          = '0;

    ecredit_if.in_force      = 1'b0;
    ecredit_if.refill        = '0;
    ecredit_if.permit        = credit_permit;
    ecredit_if.level         = '0;
    ecredit_if.credit_held   = '0;

    limit_if.rank_act_limit  = rank_act_limit;
    limit_if.subch_act_limit = subch_act_limit;
    limit_if.chan_act_limit  = chan_act_limit;
    limit_if.rd_rate         = '0;
    limit_if.wr_rate         = '0;
  end

  tq_cmd_tap u_cmd_tap (
      .clk        (clk),
      .rst_n      (rst_n),
      .sched_valid(sched_valid),
      .sched_ca0  (sched_ca0),
      .sched_ca1  (sched_ca1),
      .sched_cs   (sched_cs),
      .sched_slot (sched_slot),
      .sched_class(sched_class),
      .cfg_if     (cfg_if),
      .cand_if    (cand_if.tap)
  );

  tq_act_budget u_act_budget (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if),
      .issue_if (issue_if.unit),
      .limit_if (limit_if),
      .cand_if  (cand_if.unit),
      .tenant_if(tenant_if.budget),
      .budget_if(budget_if.budget)
  );

  tq_tenant u_tenant (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if),
      .issue_if (issue_if.unit),
      .cand_if  (cand_if.unit),
      .tenant_if(tenant_if.tenant)
  );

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
      .cand_if     (cand_if.unit),
      .faw_if      (faw_if.gate),
      .budget_if   (budget_if.gate),
      .cas_if      (cas_if.gate),
      .ref_if      (ref_if.gate),
      .therm_if    (therm_if),
      .ecredit_if  (ecredit_if.gate),
      .tenant_if   (tenant_if.gate),
      .issue_if    (issue_if.gate),
      .sched_accept(sched_accept),
      .phy_valid   (phy_valid),
      .phy_ca0     (phy_ca0),
      .phy_ca1     (phy_ca1),
      .phy_cs      (phy_cs),
      .phy_slot    (phy_slot)
  );

  // ACTIVATES OF THE TENANT ON THE ISSUE BUS
  // A plain pass is neither forced nor under its rank's minimum share. The rank is matched with
  // constant indices only.
  logic [ADD_W-1:0] charged;
  logic [ADD_W-1:0] plain;

  always_comb begin
    charged = '0;
    plain   = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        if (issue_if.lane[s][l].valid && issue_if.lane[s][l].cls == CLS_ACT &&
            issue_if.lane[s][l].tenant == tenant) begin
          logic share;
          share = 1'b0;
          for (int r = 0; r < NUM_RANKS; r++) begin
            if (issue_if.lane[s][l].rank == RANK_W'(r)) share = budget_if.min_share_ok[s][r];
          end
          charged = charged + 1'b1;
          if (!issue_if.lane[s][l].forced && !share) plain = plain + 1'b1;
        end
      end
    end
  end

  // RAMPED LIMIT OF THE TENANT
  // The tenant is bound unless MODE.TENANT is clear and its limit has reached the ceiling 4W.
  logic [ACT_LIMIT_W-1:0] limit;
  logic [ACT_LIMIT_W+1:0] ceiling;
  logic                   bound;

  assign limit   = u_tenant.limit[tenant];
  assign ceiling = (ACT_LIMIT_W + 2)'(cfg_if.cfg.bucket_len) << 6;
  assign bound   = cfg_if.cfg.mode[MODE_TENANT] || (ACT_LIMIT_W + 2)'(limit) < ceiling;

  // Limit of the cycle before, the one behind the permits in force now
  logic                   was_high;
  logic [ACT_LIMIT_W-1:0] limit_q;
  logic                   bound_q;

  always_ff @(posedge clk) begin
    was_high <= rst_n;
    limit_q  <= limit;
    bound_q  <= bound;
  end

  // Headroom behind the permits in force now, max(0, L(t) - S(t)) for the decision of cycle
  // t + 1. The window sum S(t) is the registered readout of cycle t + 1.
  logic [ SUM_W-1:0] window_sum;
  logic [ROOM_W-1:0] room;
  logic [       2:0] head;  // the same, clamped to 4

  assign window_sum = tenant_if.sum[tenant];
  assign room = (ROOM_W'(limit_q) > ROOM_W'(window_sum)) ?
      ROOM_W'(limit_q) - ROOM_W'(window_sum) : '0;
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
