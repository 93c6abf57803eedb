// Samples the tenant cover points of tq_tenant_cov from the interfaces inside tq_decide.
module tq_tenant_cov_probe
  import tq_pkg::*;
  import tq_cmd_env_pkg::tq_tenant_cov;
(
    input logic clk,
    input logic rst_n,
    input logic commit,
    input logic tenant_mode,
    input logic [NUM_REQ_CLASSES-1:0][TENANT_W-1:0] tenant_map,
    input logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0] demand_tenant,
    input logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0] allow,
    input logic [NUM_TENANTS-1:0] reached,
    input logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] limit,  // ramped limits
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0] split_out,
    input issue_t [NUM_SUBCH-1:0][NUM_PASS-1:0] lane
);

  localparam int unsigned FLAG_NEITHER = 0;
  localparam int unsigned FLAG_BOTH = 3;
  localparam int unsigned FLAG_OLDER = 4;
  localparam int unsigned EVENT_GAINED = 0;
  localparam int unsigned EVENT_AT_LIMIT = 1;
  localparam int unsigned EVENT_RAMP = 2;
  localparam int unsigned EVENT_RAMP_AFTER_GAIN = 3;

  tq_tenant_cov                                                     cov = new();

  // State of the cycle before
  logic                                                             was_high = 1'b0;
  logic                                                             commit_q = 1'b0;
  logic                                                             mode_q = 1'b0;
  logic         [NUM_REQ_CLASSES-1:0][   TENANT_W-1:0]              map_q;
  logic         [      NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0] demand_q;
  logic         [    NUM_TENANTS-1:0][ACT_LIMIT_W-1:0]              limit_q;

  // Withheld flags of the subchannels as the specification updates them from the issue bus
  logic         [      NUM_SUBCH-1:0]                               flag = '0;
  logic         [      NUM_SUBCH-1:0]                               older = '0;

  // Tenants that gained a class at the latest commit
  logic         [    NUM_TENANTS-1:0]                               gained = '0;

  always @(posedge clk) begin
    logic [  NUM_SUBCH-1:0] flag_next;
    logic [  NUM_SUBCH-1:0] older_next;
    logic [NUM_TENANTS-1:0] gained_now;

    if (!rst_n) begin
      flag   <= '0;
      older  <= '0;
      gained <= '0;
    end else begin
      // permits against the demand they were given for
      if (was_high && mode_q) begin
        for (int t = 0; t < NUM_TENANTS; t++) begin
          if (demand_q[0][t] != '0 || demand_q[1][t] != '0) begin
            for (int s = 0; s < NUM_SUBCH; s++)
            cov.cg_tenant_permit.sample(s, int'(allow[s][t]), int'(demand_q[s][t]));
          end
        end
      end

      // flags after the update of this cycle
      for (int s = 0; s < NUM_SUBCH; s++) begin
        logic act_passed;
        act_passed = 1'b0;
        for (int l = 0; l < NUM_PASS; l++)
        act_passed |= lane[s][l].valid && lane[s][l].cls == CLS_ACT;
        flag_next[s] = act_passed ? 1'b0 : (|split_out[s] || flag[s]);
      end
      for (int s = 0; s < NUM_SUBCH; s++)
      older_next[s] = flag_next[s] && (!flag_next[NUM_SUBCH-1-s] || older[s]);
      if (flag_next == '0) cov.cg_tenant_flag.sample(FLAG_NEITHER);
      else if (flag_next != '1) cov.cg_tenant_flag.sample(flag_next[0] ? 1 : 2);
      else if (older_next[0]) cov.cg_tenant_flag.sample(FLAG_OLDER);
      else if (older_next[1]) cov.cg_tenant_flag.sample(FLAG_OLDER + 1);
      else cov.cg_tenant_flag.sample(FLAG_BOTH);
      flag  <= flag_next;
      older <= older_next;

      // a commit one cycle ago that gave a tenant a class, with the tenant mode set after it
      gained_now = '0;
      if (was_high && commit_q && tenant_mode) begin
        for (int t = 0; t < NUM_TENANTS; t++) begin
          for (int c = 0; c < NUM_REQ_CLASSES; c++)
          gained_now[t] |= tenant_map[c] == TENANT_W'(t) && map_q[c] != TENANT_W'(t);
        end
        if (gained_now != '0) cov.cg_tenant_event.sample(EVENT_GAINED);
      end
      if (was_high && commit_q) gained <= gained_now;

      if (reached != '0) cov.cg_tenant_event.sample(EVENT_AT_LIMIT);

      // ramped limits rising, and rising after a gained class
      if (was_high) begin
        for (int t = 0; t < NUM_TENANTS; t++) begin
          if (limit[t] > limit_q[t]) begin
            cov.cg_tenant_event.sample(EVENT_RAMP);
            if (gained[t]) cov.cg_tenant_event.sample(EVENT_RAMP_AFTER_GAIN);
          end
        end
      end
    end

    was_high <= rst_n;
    commit_q <= commit;
    mode_q   <= tenant_mode;
    map_q    <= tenant_map;
    demand_q <= demand_tenant;
    limit_q  <= limit;
  end

endmodule
