// Bound checks of tq_tenant on its windows, split, honoured permits, ramp and reached pulses.
module tq_tenant_chk
  import tq_pkg::*;
(
    input logic                                                                   clk,
    input logic                                                                   rst_n,
    input issue_t [      NUM_SUBCH-1:0][   NUM_PASS-1:0]                          lane,
    input logic   [      NUM_SUBCH-1:0][  NUM_RANKS-1:0]                          min_share_ok,
    input logic                                                                   commit,
    input logic                                                                   bucket_end,
    input logic   [$clog2(NUM_BUCKETS)-1:0]                                       bucket,
    input logic                                                                   mode_on,
    input logic   [   BUCKET_LEN_W-1:0]                                           bucket_len,
    input logic   [    ACT_LIMIT_W-1:0]                                           ramp_step,
    input logic   [NUM_REQ_CLASSES-1:0][   TENANT_W-1:0]                          tenant_map,
    input logic   [    NUM_TENANTS-1:0][ACT_LIMIT_W-1:0]                          tenant_limit,
    input logic   [      NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0]             demand,
    input logic                                                                   split_priority,
    input logic   [    NUM_TENANTS-1:0][ACT_LIMIT_W-1:0]                          limit,
    input logic   [      NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0]             allow,
    input logic   [    NUM_TENANTS-1:0][TENANT_SUM_W-1:0]                         sum,
    input logic   [    NUM_TENANTS-1:0]                                           reached
);

  localparam int ALLOW_MAX = NUM_PASS;
  localparam int HEAD_MAX = NUM_SUBCH * NUM_PASS;
  localparam int CEILING_SHIFT = $clog2(NUM_BUCKETS) + 2;

  // ACTIVATES OF EACH TENANT ON THE BUS
  int lane_acts[NUM_TENANTS];

  always_comb begin
    for (int u = 0; u < NUM_TENANTS; u++) begin
      lane_acts[u] = 0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int l = 0; l < NUM_PASS; l++) begin
          if (lane[s][l].valid && lane[s][l].cls == CLS_ACT && int'(lane[s][l].tenant) == u) begin
            lane_acts[u]++;
          end
        end
      end
    end
  end

  // SHADOW WINDOWS
  // Every bucket is counted apart and the window summed whole, where the unit keeps a running sum
  int shadow_count[NUM_TENANTS][NUM_BUCKETS];
  int shadow_sum[NUM_TENANTS];

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUM_TENANTS; u++) begin
      if (!rst_n) begin
        for (int b = 0; b < NUM_BUCKETS; b++) shadow_count[u][b] <= 0;
      end else begin
        shadow_count[u][bucket] <= shadow_count[u][bucket] + lane_acts[u];
        if (bucket_end) shadow_count[u][(int'(bucket)+1)%NUM_BUCKETS] <= 0;
      end
    end
  end

  always_comb begin
    for (int u = 0; u < NUM_TENANTS; u++) begin
      shadow_sum[u] = 0;
      for (int b = 0; b < NUM_BUCKETS; b++) shadow_sum[u] += shadow_count[u][b];
    end
  end

  // INPUTS OF THE PREVIOUS CYCLE
  // The permits, the sum and the limit in force were formed from these. The unit registers its
  // target, so the target of the last ramp step is two cycles old.
  logic live_q;
  logic ramp_live_q;
  logic commit_q;
  logic mode_q;
  logic bucket_end_q;
  logic priority_q;
  logic [ACT_LIMIT_W-1:0] ramp_step_q;
  logic [ACT_LIMIT_W-1:0] ceiling_q;
  logic [NUM_REQ_CLASSES-1:0][TENANT_W-1:0] map_q;
  logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] tenant_limit_q;
  logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] target_q;
  logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] target_qq;
  logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] limit_q;
  logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0] demand_q;
  logic [NUM_TENANTS-1:0] at_limit;  // at its limit in the last cycle, by the sum it left
  logic [NUM_TENANTS-1:0] at_limit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q      <= 1'b0;
      ramp_live_q <= 1'b0;
      commit_q    <= 1'b0;
      map_q       <= '0;
      at_limit_q  <= '0;
    end else begin
      live_q      <= 1'b1;
      ramp_live_q <= live_q;
      commit_q    <= commit;
      map_q       <= tenant_map;
      at_limit_q  <= at_limit;
    end
    mode_q         <= mode_on;
    bucket_end_q   <= bucket_end;
    priority_q     <= split_priority;
    ramp_step_q    <= ramp_step;
    ceiling_q      <= ACT_LIMIT_W'(bucket_len) << CEILING_SHIFT;
    tenant_limit_q <= tenant_limit;
    limit_q        <= limit;
    demand_q       <= demand;
    target_qq      <= target_q;
    for (int u = 0; u < NUM_TENANTS; u++) begin
      target_q[u] <= mode_on ? tenant_limit[u] : ACT_LIMIT_W'(bucket_len) << CEILING_SHIFT;
    end
  end

  // VIOLATIONS
  logic [NUM_TENANTS-1:0] gained;
  logic [NUM_TENANTS-1:0] sum_mismatch;
  logic [NUM_TENANTS-1:0] split_over;
  logic [NUM_TENANTS-1:0] split_short;
  logic [NUM_TENANTS-1:0] split_contest;
  logic [NUM_TENANTS-1:0] not_unbound;
  logic [NUM_TENANTS-1:0] ramp_tighten;
  logic [NUM_TENANTS-1:0] ramp_rise;
  logic [NUM_TENANTS-1:0] ramp_restart;
  logic [NUM_TENANTS-1:0] reached_wrong;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0] act_unpermitted;

  always_comb begin
    for (int u = 0; u < NUM_TENANTS; u++) begin
      int head;
      int lead;
      bit unbound;
      at_limit[u] = live_q && mode_q && ACT_LIMIT_W'(sum[u]) >= tenant_limit_q[u];
      gained[u] = 1'b0;
      for (int c = 0; c < NUM_REQ_CLASSES; c++) begin
        gained[u] |= int'(tenant_map[c]) == u && int'(map_q[c]) != u;
      end
      gained[u] &= commit_q && mode_on;
      sum_mismatch[u] = int'(sum[u]) != shadow_sum[u];

      // Split of the headroom that the last cycle left
      head = int'(limit_q[u]) - int'(sum[u]);
      head = (head < 0) ? 0 : (head > HEAD_MAX) ? HEAD_MAX : head;
      unbound = !mode_q && limit_q[u] >= ceiling_q;
      not_unbound[u] = live_q && unbound && (allow[0][u] != ALLOW_W'(ALLOW_MAX) ||
                                              allow[1][u] != ALLOW_W'(ALLOW_MAX));
      split_over[u] = live_q && !unbound && int'(allow[0][u]) + int'(allow[1][u]) > head;
      split_short[u] = 1'b0;
      split_contest[u] = 1'b0;
      lead = 0;
      if (int'(demand_q[0][u]) + int'(demand_q[1][u]) <= head) begin
        for (int s = 0; s < NUM_SUBCH; s++) begin
          split_short[u] |= live_q && !unbound && allow[s][u] < demand_q[s][u];
        end
      end else begin
        lead = (int'(demand_q[priority_q][u]) < head) ? int'(demand_q[priority_q][u]) : head;
        split_contest[u] = live_q && !unbound && (int'(allow[priority_q][u]) != lead ||
                                                 int'(allow[!priority_q][u]) != head - lead);
      end

      // A target at or below the limit is the next limit, and the limit rises only at a bucket
      // end, by the step at most and never past the target. A gained class caps it at the sum.
      ramp_tighten[u] = ramp_live_q && target_qq[u] <= limit_q[u] && !(limit[u] == target_qq[u] ||
          (gained[u] && limit[u] == ACT_LIMIT_W'(sum[u]) && limit[u] < target_qq[u]));
      ramp_rise[u] = ramp_live_q && limit[u] > limit_q[u] && !(bucket_end_q &&
          limit[u] <= target_qq[u] && int'(limit[u]) <= int'(limit_q[u]) + int'(ramp_step_q));
      ramp_restart[u] = live_q && gained[u] && limit[u] > ACT_LIMIT_W'(sum[u]);

      // The pulse follows the first cycle at the limit
      reached_wrong[u] = reached[u] != (at_limit[u] && !at_limit_q[u]);
    end

    // The m-th activate of a tenant in a subchannel needs a permit of m, unless it was forced or
    // its rank was under the minimum share
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        int m;
        m = 0;
        for (int k = 0; k <= l; k++) begin
          m += int'(lane[s][k].valid && lane[s][k].cls == CLS_ACT &&
                    lane[s][k].tenant == lane[s][l].tenant);
        end
        act_unpermitted[s][l] = live_q && lane[s][l].valid && lane[s][l].cls == CLS_ACT &&
            !lane[s][l].forced && !min_share_ok[s][lane[s][l].rank] &&
            m > int'(allow[s][lane[s][l].tenant]);
      end
    end
  end

  // ASSERTIONS
  for (genvar u = 0; u < NUM_TENANTS; u++) begin : g_tenant
    a_window_sum :
    assert property (@(posedge clk) disable iff (!rst_n) !sum_mismatch[u])
    else $error("tenant %0d window sum %0d, the buckets hold %0d", u, sum[u], shadow_sum[u]);

    a_split_headroom :
    assert property (@(posedge clk) disable iff (!rst_n) !split_over[u])
    else
      $error(
          "tenant %0d allow %0d + %0d above headroom, limit %0d sum %0d",
          u,
          allow[0][u],
          allow[1][u],
          limit_q[u],
          sum[u]
      );

    a_split_demand :
    assert property (@(posedge clk) disable iff (!rst_n) !split_short[u])
    else $error("tenant %0d allow below a demand that the headroom covers", u);

    a_split_contest :
    assert property (@(posedge clk) disable iff (!rst_n) !split_contest[u])
    else $error("tenant %0d split of a contested headroom, priority %0d", u, priority_q);

    a_unbound :
    assert property (@(posedge clk) disable iff (!rst_n) !not_unbound[u])
    else $error("tenant %0d unbound but allow %0d %0d", u, allow[0][u], allow[1][u]);

    a_ramp_tighten :
    assert property (@(posedge clk) disable iff (!rst_n) !ramp_tighten[u])
    else $error("tenant %0d limit %0d, target %0d was at or below it", u, limit[u], target_qq[u]);

    a_ramp_rise :
    assert property (@(posedge clk) disable iff (!rst_n) !ramp_rise[u])
    else $error("tenant %0d limit rose from %0d to %0d", u, limit_q[u], limit[u]);

    a_ramp_restart :
    assert property (@(posedge clk) disable iff (!rst_n) !ramp_restart[u])
    else $error("tenant %0d gained a class, limit %0d above sum %0d", u, limit[u], sum[u]);

    a_reached :
    assert property (@(posedge clk) disable iff (!rst_n) !reached_wrong[u])
    else $error("tenant %0d reached is %0d", u, reached[u]);
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar l = 0; l < NUM_PASS; l++) begin : g_lane
      a_tenant_permitted :
      assert property (@(posedge clk) disable iff (!rst_n) !act_unpermitted[s][l])
      else $error("activate on lane %0d.%0d passed without a tenant permit", s, l);
    end
  end

endmodule
