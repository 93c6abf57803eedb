// Formal harness of the tenant windows of tq_tenant alone, with the permit step rule assumed.
module tq_formal_tenant_window
  import tq_pkg::*;
#(
    parameter int unsigned MAX_BUCKET_LEN = 256  // longest bucket, in cycles
) (
    input logic                clk,
    input logic                rst_n,
    input logic [TENANT_W-1:0] tenant,  // tenant under proof, held from the first cycle

    // Free issue bus, with the minimum-share permits in force
    input logic   [NUM_SUBCH-1:0][ NUM_PASS-1:0]                  lane_valid,
    input logic   [NUM_SUBCH-1:0][ NUM_PASS-1:0]                  lane_act,
    input logic   [NUM_SUBCH-1:0][ NUM_PASS-1:0][   TENANT_W-1:0] lane_tenant,
    input logic   [NUM_SUBCH-1:0][ NUM_PASS-1:0]                  lane_forced,
    input logic   [NUM_SUBCH-1:0][ NUM_PASS-1:0]                  lane_share,  // min_share_ok
    input logic   [NUM_SUBCH-1:0][NUM_TENANTS-1:0][    ALLOW_W-1:0] demand_tenant,
    input logic                                                     split_priority,
    input logic   [NUM_SUBCH-1:0]                                   reserve,
    input logic   [NUM_SUBCH-1:0][   TENANT_W-1:0]                  reserve_tenant,

    // Free timebase and commits
    input logic bucket_end,
    input logic window_end,
    input logic period_end,
    input logic commit_request,
    input cfg_t commit_value
);

  localparam int unsigned AGE_W = $clog2(MAX_BUCKET_LEN);
  localparam int unsigned MAX_ADD = NUM_SUBCH * NUM_PASS;
  localparam int unsigned ADD_W = $clog2(MAX_ADD + 1);
  localparam int unsigned COUNT_W = $clog2(MAX_ADD * 256 + 1);
  localparam int unsigned SUM_W = TENANT_SUM_W;
  localparam int unsigned ROOM_W = ACT_LIMIT_W + 1;

  // ACTIVE REGISTERS
  // Buckets of 1 to MAX_BUCKET_LEN cycles, and commits of the budget fields at bucket ends
  tq_cfg_if cfg_if ();
  logic             started;
  logic [AGE_W-1:0] bucket_age;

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
      .bucket_age    (bucket_age),
      .cfg_if        (cfg_if)
  );

  // UNIT
  tq_issue_if issue_if ();
  tq_cand_if cand_if ();
  tq_tenant_if tenant_if ();

  tq_formal_issue u_issue (
      .lane_valid (lane_valid),
      .lane_act   (lane_act),
      .lane_other ('0),
      .lane_rank  ('0),
      .lane_bg    ('0),
      .lane_ba    ('0),
      .lane_slot  ('0),
      .lane_forced(lane_forced),
      .lane_tenant(lane_tenant),
      .stalled    ('0),
      .hot_pass   ('0),
      .issue_if   (issue_if)
  );

  always_comb begin
    cand_if.cand             = '0;
    cand_if.now              = '0;
    cand_if.demand_act       = '0;
    cand_if.demand_tenant    = demand_tenant;

    tenant_if.split_priority = split_priority;
    tenant_if.reserve        = reserve;
    tenant_if.reserve_tenant = reserve_tenant;
  end

  tq_tenant u_tenant (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if),
      .issue_if (issue_if.unit),
      .cand_if  (cand_if.unit),
      .tenant_if(tenant_if.tenant)
  );

  // ACTIVATES OF THE TENANT
  logic [ADD_W-1:0] charged;
  logic [ADD_W-1:0] plain;

  tq_formal_tenant_count u_count (
      .tenant (tenant),
      .lane   (issue_if.lane),
      .share  (lane_share),
      .charged(charged),
      .plain  (plain)
  );

  // STEP RULE, AS PROVED BY THE STEP TASK
  // In a cycle after one in which the tenant is bound, plain(t + 1) <= max(0, L(t) - S(t)).
  logic                   was_high;
  logic [ACT_LIMIT_W-1:0] limit_q;
  logic                   bound_q;
  logic [      SUM_W-1:0] window_sum;
  logic [     ROOM_W-1:0] room;

  tq_formal_tenant_room u_room (
      .clk       (clk),
      .rst_n     (rst_n),
      .started   (started),
      .tenant    (tenant),
      .cfg       (cfg_if.cfg),
      .limits    (u_tenant.limit),
      .sums      (tenant_if.sum),
      .was_high  (was_high),
      .limit_q   (limit_q),
      .bound_q   (bound_q),
      .window_sum(window_sum),
      .room      (room)
  );

  always_comb begin
    if (rst_n && was_high && bound_q) assume (ROOM_W'(plain) <= room);
  end

  // WINDOW HISTORY
  // The harness keeps its own counts by age, newest bucket first, with a registered sum of the
  // counts younger than each age. A bucket end shifts both by one place and only adds, so every
  // helper invariant below follows from the cycle before. A sum over the unit's counts, when they
  // were a circular buffer, did not close by induction in ten minutes. The window sums are the
  // last prefixes, because an adder chain over the counts took more than twice as long to prove.
  logic [NUM_BUCKETS-1:0][  COUNT_W-1:0] all_count;  // index is the age in buckets
  logic [NUM_BUCKETS-1:0][  COUNT_W-1:0] plain_count;
  logic [NUM_BUCKETS:1  ][    SUM_W-1:0] all_prefix;  // counts of ages below the index
  logic [NUM_BUCKETS:1  ][    SUM_W-1:0] plain_prefix;
  logic [      SUM_W-1:0]                all_sum;
  logic [      SUM_W-1:0]                plain_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      all_count    <= '0;
      plain_count  <= '0;
      all_prefix   <= '0;
      plain_prefix <= '0;
    end else if (bucket_end) begin
      all_count <= {all_count[NUM_BUCKETS-2:1], all_count[0] + COUNT_W'(charged), COUNT_W'(0)};
      plain_count <= {plain_count[NUM_BUCKETS-2:1], plain_count[0] + COUNT_W'(plain),
                      COUNT_W'(0)};
      all_prefix[1] <= '0;
      plain_prefix[1] <= '0;
      for (int i = 2; i <= NUM_BUCKETS; i++) begin
        all_prefix[i]   <= all_prefix[i-1] + SUM_W'(charged);
        plain_prefix[i] <= plain_prefix[i-1] + SUM_W'(plain);
      end
    end else begin
      all_count[0]   <= all_count[0] + COUNT_W'(charged);
      plain_count[0] <= plain_count[0] + COUNT_W'(plain);
      for (int i = 1; i <= NUM_BUCKETS; i++) begin
        all_prefix[i]   <= all_prefix[i] + SUM_W'(charged);
        plain_prefix[i] <= plain_prefix[i] + SUM_W'(plain);
      end
    end
  end

  assign all_sum   = all_prefix[NUM_BUCKETS];
  assign plain_sum = plain_prefix[NUM_BUCKETS];

  // Counts of the unit for the tenant under proof, by age
  logic [NUM_TENANTS-1:0][NUM_BUCKETS-1:0][COUNT_W-1:0] unit_count;
  logic [NUM_BUCKETS-1:0][    COUNT_W-1:0]              unit_by_age;

  for (genvar u = 0; u < NUM_TENANTS; u++) begin : g_unit
    assign unit_count[u] = {u_tenant.g_window[u].u_window.finished_q,
                            u_tenant.g_window[u].u_window.current_q};
  end

  assign unit_by_age = unit_count[tenant];

  // Limit behind the permits of the latest plain pass
  logic [ACT_LIMIT_W-1:0] last_limit;
  logic                   last_bound;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_limit <= '0;
      last_bound <= 1'b0;
    end else if (plain != '0) begin
      last_limit <= limit_q;
      last_bound <= bound_q && was_high;
    end
  end

  // HELPER INVARIANTS
  // The prefixes are the sums of the counts, the counts are the unit's, and no prefix can wrap
  // because a bucket takes at most MAX_ADD activates a cycle.
  always_comb begin
    if (started) begin
      for (int i = 0; i < NUM_BUCKETS; i++) begin
        assert (all_count[i] == unit_by_age[i]);
        assert (plain_count[i] <= all_count[i]);
      end
      assert (all_prefix[1] == SUM_W'(all_count[0]));
      assert (plain_prefix[1] == SUM_W'(plain_count[0]));
      for (int i = 1; i < NUM_BUCKETS; i++) begin
        assert (all_prefix[i+1] == all_prefix[i] + SUM_W'(all_count[i]));
        assert (plain_prefix[i+1] == plain_prefix[i] + SUM_W'(plain_count[i]));
      end
      for (int i = 1; i <= NUM_BUCKETS; i++) begin
        assert (plain_prefix[i] <= all_prefix[i]);
        assert (all_prefix[i] <= SUM_W'(MAX_ADD * MAX_BUCKET_LEN * (i - 1)) +
                                 SUM_W'(MAX_ADD) * SUM_W'(bucket_age));
      end
    end
  end

  // PROPERTIES
  // The readout is the sum of the tenant's activates in the last 16 buckets, and the plain passes
  // in the window never exceed the limit behind the permits of the latest plain pass.
  always_comb begin
    if (started) begin
      assert (window_sum == all_sum);
      if (last_bound) assert (ROOM_W'(plain_sum) <= ROOM_W'(last_limit));
    end
  end

endmodule
