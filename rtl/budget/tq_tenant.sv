// Per-tenant activate windows, ramped tenant limits and the tenant permits of the next cycle.
module tq_tenant
  import tq_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          tq_cfg_if.unit      cfg_if,
          tq_issue_if.unit    issue_if,
          tq_cand_if.unit     cand_if,
          tq_tenant_if.tenant tenant_if
);

  // Sized for four activates of one tenant in every cycle of 256-cycle buckets
  localparam int unsigned MAX_BUCKET_LEN = 256;
  localparam int unsigned MAX_ADD = NUM_SUBCH * NUM_PASS;
  localparam int unsigned ADD_W = $clog2(MAX_ADD + 1);
  localparam int unsigned COUNT_W = $clog2(MAX_ADD * MAX_BUCKET_LEN + 1);
  localparam int unsigned SUM_W = TENANT_SUM_W;
  localparam int unsigned NEAR_W = 4;  // differences clipped to 0..8, enough for four passes
  localparam logic [ACT_LIMIT_W-1:0] NEAR_MAX = ACT_LIMIT_W'(2 * MAX_ADD);
  localparam int unsigned CEILING_SHIFT = $clog2(NUM_BUCKETS) + 2;  // 4W from BUCKET_LEN
  localparam logic [ALLOW_W-1:0] ALLOW_MAX = ALLOW_W'(NUM_PASS);
  localparam logic [HEAD_W-1:0] HEAD_MAX = HEAD_W'(MAX_ADD);
  localparam logic [ACT_LIMIT_W-1:0] RESET_CEILING =
      ACT_LIMIT_W'(tq_csr_pkg::CFG_RESET.bucket_len) << CEILING_SHIFT;

  // LANE DECODE
  logic [NUM_TENANTS-1:0][ADD_W-1:0] add;

  always_comb begin
    for (int unsigned u = 0; u < NUM_TENANTS; u++) begin
      add[u] = '0;
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        for (int unsigned l = 0; l < NUM_PASS; l++) begin
          add[u] += ADD_W'(issue_if.lane[s][l].valid && issue_if.lane[s][l].cls == CLS_ACT &&
                           issue_if.lane[s][l].tenant == TENANT_W'(u));
        end
      end
    end
  end

  // WINDOWS
  logic [NUM_TENANTS-1:0][MAX_ADD:0][SUM_W-1:0] sum_next;
  logic [NUM_TENANTS-1:0][SUM_W-1:0] sum;

  for (genvar u = 0; u < NUM_TENANTS; u++) begin : g_window
    tq_act_window #(
        .MAX_ADD(MAX_ADD),
        .ADD_W  (ADD_W),
        .COUNT_W(COUNT_W),
        .SUM_W  (SUM_W)
    ) u_window (
        .clk       (clk),
        .rst_n     (rst_n),
        .bucket_end(cfg_if.bucket_end),
        .add       (add[u]),
        .sum_next  (sum_next[u]),
        .sum       (sum[u])
    );
  end

  // TARGETS
  logic                                    mode_on;
  logic [ACT_LIMIT_W-1:0]                  ceiling;
  logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] target_q;

  assign mode_on = cfg_if.cfg.mode[MODE_TENANT];
  assign ceiling = ACT_LIMIT_W'(cfg_if.cfg.bucket_len) << CEILING_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_q <= {NUM_TENANTS{RESET_CEILING}};
    end else begin
      for (int unsigned u = 0; u < NUM_TENANTS; u++) begin
        target_q[u] <= mode_on ? cfg_if.cfg.tenant_act_limit[u] : ceiling;
      end
    end
  end

  // CLASS GAINS
  // The new map is active in the cycle after the commit pulse, and is compared there with the
  // map of the commit cycle.
  logic                                     commit_q;
  logic [NUM_REQ_CLASSES-1:0][TENANT_W-1:0] map_q;
  logic [    NUM_TENANTS-1:0]               gained;

  always_comb begin
    for (int unsigned u = 0; u < NUM_TENANTS; u++) begin
      gained[u] = 1'b0;
      for (int unsigned c = 0; c < NUM_REQ_CLASSES; c++) begin
        gained[u] |= cfg_if.cfg.tenant_map[c] == TENANT_W'(u) && map_q[c] != TENANT_W'(u);
      end
      gained[u] &= commit_q && mode_on;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      map_q    <= '0;
    end else begin
      commit_q <= cfg_if.commit;
      map_q    <= cfg_if.cfg.tenant_map;
    end
  end

  // RAMPED LIMITS
  // The limit in force is the ramp register, restarted at the window sum of the commit cycle
  // when the tenant gains a class.
  logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] limit_q;
  logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] limit;
  logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] limit_next;

  always_comb begin
    for (int unsigned u = 0; u < NUM_TENANTS; u++) begin
      logic [ACT_LIMIT_W:0] raised;
      if (gained[u] && ACT_LIMIT_W'(sum[u]) < limit_q[u]) limit[u] = ACT_LIMIT_W'(sum[u]);
      else limit[u] = limit_q[u];
      raised = {1'b0, limit[u]} + {1'b0, cfg_if.cfg.ramp_act};
      if (target_q[u] <= limit[u]) limit_next[u] = target_q[u];
      else if (cfg_if.bucket_end)
        limit_next[u] = (raised < {1'b0, target_q[u]}) ? raised[ACT_LIMIT_W-1:0] : target_q[u];
      else limit_next[u] = limit[u];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) limit_q <= {NUM_TENANTS{RESET_CEILING}};
    else limit_q <= limit_next;
  end

  // PERMITS PER OUTCOME
  // Index [tenant][passes this cycle][priority subchannel]. The headroom and the at-limit
  // compare come from registered state, and only the split takes the demand of the tap's C1,
  // raised to 1 for the tenant that a flagged subchannel holds in reserve.
  logic [NUM_TENANTS-1:0][MAX_ADD:0][NUM_SUBCH-1:0][NUM_SUBCH-1:0][ALLOW_W-1:0] share;
  logic [NUM_TENANTS-1:0][MAX_ADD:0] at_limit;
  logic [NUM_TENANTS-1:0] unbound;

  always_comb begin
    for (int unsigned u = 0; u < NUM_TENANTS; u++) begin
      logic [ACT_LIMIT_W-1:0] kept;
      logic [NEAR_W-1:0] room;
      logic [NEAR_W-1:0] short;
      logic [NUM_SUBCH-1:0][ALLOW_W-1:0] demand;
      kept = ACT_LIMIT_W'(sum_next[u][0]);
      room = NEAR_W'(limit_room(limit[u], kept, NEAR_MAX));
      short = NEAR_W'(limit_room(cfg_if.cfg.tenant_act_limit[u], kept, NEAR_MAX));
      unbound[u] = !mode_on && limit[u] >= ceiling;
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        demand[s] = cand_if.demand_tenant[s][u];
        if (tenant_if.reserve[s] && tenant_if.reserve_tenant[s] == TENANT_W'(u) && demand[s] == '0)
          demand[s] = ALLOW_W'(1);
      end
      for (int unsigned k = 0; k <= MAX_ADD; k++) begin
        logic [HEAD_W-1:0] head;
        if (room <= NEAR_W'(k)) head = '0;
        else if (room >= NEAR_W'(k) + NEAR_W'(HEAD_MAX)) head = HEAD_MAX;
        else head = HEAD_W'(room - NEAR_W'(k));
        at_limit[u][k] = mode_on && short <= NEAR_W'(k);
        for (int unsigned p = 0; p < NUM_SUBCH; p++) begin
          share[u][k][p] = unbound[u] ? {NUM_SUBCH{ALLOW_MAX}} : split_allow(head, demand, p[0]);
        end
      end
    end
  end

  // PERMIT AND EVENT FLOPS
  logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0] allow_q;
  logic [NUM_TENANTS-1:0] at_limit_q;
  logic [NUM_TENANTS-1:0] reached_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allow_q    <= '0;
      at_limit_q <= '0;
      reached_q  <= '0;
    end else begin
      for (int unsigned u = 0; u < NUM_TENANTS; u++) begin
        for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
          allow_q[s][u] <= share[u][add[u]][tenant_if.split_priority][s];
        end
        at_limit_q[u] <= at_limit[u][add[u]];
        reached_q[u]  <= at_limit[u][add[u]] && !at_limit_q[u];
      end
    end
  end

  assign tenant_if.allow   = allow_q;
  assign tenant_if.sum     = sum;
  assign tenant_if.reached = reached_q;

endmodule
