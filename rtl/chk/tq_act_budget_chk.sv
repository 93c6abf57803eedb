// Bound checks of tq_act_budget on its sums, permit ranges, demand split, flags and honoured permits.
module tq_act_budget_chk
  import tq_pkg::*;
#(
    parameter int unsigned RANK_SUM_W  = 13,
    parameter int unsigned SUBCH_SUM_W = 14,
    parameter int unsigned CHAN_SUM_W  = 15
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input issue_t [  NUM_SUBCH-1:0][   NUM_PASS-1:0]                  lane,
    input logic   [  NUM_SUBCH-1:0][  NUM_RANKS-1:0][ACT_LIMIT_W-1:0] rank_limit,
    input logic   [  NUM_SUBCH-1:0][ACT_LIMIT_W-1:0]                  subch_limit,
    input logic   [ACT_LIMIT_W-1:0]                                   chan_limit,
    input logic   [ACT_LIMIT_W-1:0]                                   min_share,
    input logic   [ACT_LIMIT_W-1:0]                                   emer_limit,
    input logic   [  NUM_SUBCH-1:0][  NUM_RANKS-1:0][ RANK_SUM_W-1:0] rank_sum,
    input logic   [  NUM_SUBCH-1:0][SUBCH_SUM_W-1:0]                  subch_sum,
    input logic   [ CHAN_SUM_W-1:0]                                   chan_sum,
    input logic   [  NUM_SUBCH-1:0][    ALLOW_W-1:0]                  demand,
    input cand_t  [  NUM_SUBCH-1:0][   NUM_CAND-1:0]                  cand,
    input logic   [  NUM_SUBCH-1:0][   NUM_CAND-1:0]                  split_out,
    input logic   [  NUM_SUBCH-1:0][   NUM_CAND-1:0]                  split_clear,
    input logic                                                       split_priority,
    input logic   [  NUM_SUBCH-1:0]                                   flag,
    input logic   [  NUM_SUBCH-1:0][   TENANT_W-1:0]                  flag_tenant,
    input logic   [  NUM_SUBCH-1:0][     RANK_W-1:0]                  flag_rank,
    input logic   [  NUM_SUBCH-1:0][     BANK_W-1:0]                  flag_bank,
    input logic   [  NUM_SUBCH-1:0][  NUM_RANKS-1:0]                  rank_ok,
    input logic   [  NUM_SUBCH-1:0][  NUM_RANKS-1:0]                  min_share_ok,
    input logic   [  NUM_SUBCH-1:0][  NUM_RANKS-1:0]                  emer_rank_ok,
    input logic   [  NUM_SUBCH-1:0][    ALLOW_W-1:0]                  subch_allow,
    input logic   [  NUM_SUBCH-1:0][    ALLOW_W-1:0]                  chan_allow
);

  localparam int MAX_RANK_SUM = NUM_BUCKETS * 256;
  localparam int ALLOW_MAX = NUM_PASS;

  // LIMITS, DEMAND AND PRIORITY OF THE PREVIOUS CYCLE
  // The permits in force were computed from these.
  logic live_q;
  logic [NUM_SUBCH-1:0][ALLOW_W-1:0] demand_q;
  logic [NUM_SUBCH-1:0] reserve_q;
  logic priority_q;
  logic [NUM_SUBCH-1:0] flag_expect;
  logic [NUM_SUBCH-1:0][TENANT_W-1:0] tenant_expect;
  logic [NUM_SUBCH-1:0][RANK_W-1:0] rank_expect;
  logic [NUM_SUBCH-1:0][BANK_W-1:0] bank_expect;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][ACT_LIMIT_W-1:0] rank_limit_q;
  logic [NUM_SUBCH-1:0][ACT_LIMIT_W-1:0] subch_limit_q;
  logic [ACT_LIMIT_W-1:0] chan_limit_q;
  logic [ACT_LIMIT_W-1:0] min_share_q;
  logic [ACT_LIMIT_W-1:0] emer_limit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
    rank_limit_q  <= rank_limit;
    subch_limit_q <= subch_limit;
    chan_limit_q  <= chan_limit;
    min_share_q   <= min_share;
    emer_limit_q  <= emer_limit;
    demand_q      <= demand;
    reserve_q     <= flag;
    priority_q    <= split_priority;
  end

  // The split counts a flag held at the start of the last cycle as one activate of demand
  int demand_held[NUM_SUBCH];

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      demand_held[s] = int'(demand_q[s]);
      if (reserve_q[s] && demand_held[s] == 0) demand_held[s] = 1;
    end
  end

  // A pass clears the flag and a withhold on a channel-wide headroom sets it. A leave-out of the
  // remembered activate that no headroom frees clears it, unless a withhold takes it over.
  logic [NUM_SUBCH-1:0] act_passed;
  logic [NUM_SUBCH-1:0] released;
  logic [NUM_SUBCH-1:0] armed;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      act_passed[s] = 1'b0;
      for (int l = 0; l < NUM_PASS; l++) begin
        act_passed[s] |= lane[s][l].valid && lane[s][l].cls == CLS_ACT;
      end
      released[s] = 1'b0;
      for (int c = 0; c < NUM_CAND; c++) begin
        if (split_clear[s][c] && cand[s][c].rank == flag_rank[s] &&
            {cand[s][c].bg, cand[s][c].ba} == flag_bank[s])
          released[s] = 1'b1;
      end
      armed[s] = !act_passed[s] && |split_out[s] && (!flag[s] || released[s]);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      if (!rst_n) flag_expect[s] <= 1'b0;
      else if (act_passed[s]) flag_expect[s] <= 1'b0;
      else if (|split_out[s]) flag_expect[s] <= 1'b1;
      else if (flag[s] && released[s]) flag_expect[s] <= 1'b0;
      else flag_expect[s] <= flag[s];
    end
  end

  // An armed flag takes the withhold that is first in offer order, and a held flag keeps it
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      tenant_expect[s] <= flag_tenant[s];
      rank_expect[s]   <= flag_rank[s];
      bank_expect[s]   <= flag_bank[s];
      for (int c = NUM_CAND - 1; c >= 0; c--) begin
        if (armed[s] && split_out[s][c]) begin
          tenant_expect[s] <= cand[s][c].tenant;
          rank_expect[s]   <= cand[s][c].rank;
          bank_expect[s]   <= {cand[s][c].bg, cand[s][c].ba};
        end
      end
    end
  end

  // VIOLATIONS
  logic [NUM_SUBCH-1:0]                allow_range;
  logic [NUM_SUBCH-1:0]                subch_over;
  logic                                split_over;
  logic                                split_short;
  logic                                split_contest;
  logic                                split_order;
  logic                                flag_update;
  logic [NUM_SUBCH-1:0]                tenant_update;
  logic [NUM_SUBCH-1:0]                remembered_update;
  logic [NUM_SUBCH-1:0]                subch_mismatch;
  logic                                chan_mismatch;
  logic                                sum_range;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] rank_permit;
  logic [NUM_SUBCH-1:0]                rank_twice;
  logic [NUM_SUBCH-1:0][ NUM_PASS-1:0] act_unpermitted;

  always_comb begin
    int total;
    int chan_head;
    int lead;
    total = 0;
    chan_head = int'(chan_limit_q) - int'(chan_sum);
    if (chan_head < 0) chan_head = 0;
    if (chan_head > 2 * ALLOW_MAX) chan_head = 2 * ALLOW_MAX;
    split_over = live_q && (int'(chan_allow[0]) + int'(chan_allow[1]) > chan_head);

    // Demand the headroom covers is granted, and a larger demand is met first on the priority
    // subchannel, which gets min(h, d[p]) while the other takes the rest
    split_short = 1'b0;
    split_contest = 1'b0;
    lead = 0;
    if (demand_held[0] + demand_held[1] <= chan_head) begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        split_short |= live_q && int'(chan_allow[s]) < demand_held[s];
      end
    end else begin
      lead = (demand_held[priority_q] < chan_head) ? demand_held[priority_q] : chan_head;
      split_contest = live_q && (int'(chan_allow[priority_q]) != lead ||
                                 int'(chan_allow[!priority_q]) != chan_head - lead);
    end

    // The flags after the last update chose the priority of the permits in force
    split_order = live_q && (flag[0] != flag[1]) && (priority_q != flag[1]);
    flag_update = live_q && (flag != flag_expect);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      tenant_update[s] = live_q && flag[s] && flag_tenant[s] != tenant_expect[s];
      remembered_update[s]  = live_q && flag[s] && (flag_rank[s] != rank_expect[s] ||
                                               flag_bank[s] != bank_expect[s]);
    end
    sum_range = 1'b0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int ranks_total;
      int subch_head;
      int acts;
      ranks_total = 0;
      allow_range[s] = (int'(subch_allow[s]) > ALLOW_MAX) || (int'(chan_allow[s]) > ALLOW_MAX);
      subch_head = int'(subch_limit_q[s]) - int'(subch_sum[s]);
      if (subch_head < 0) subch_head = 0;
      subch_over[s] = live_q && (int'(subch_allow[s]) > subch_head);
      for (int r = 0; r < NUM_RANKS; r++) begin
        ranks_total += int'(rank_sum[s][r]);
        if (int'(rank_sum[s][r]) > MAX_RANK_SUM) sum_range = 1'b1;
        rank_permit[s][r] = live_q && (
            (rank_ok[s][r] != (ACT_LIMIT_W'(rank_sum[s][r]) < rank_limit_q[s][r])) ||
            (min_share_ok[s][r] != (ACT_LIMIT_W'(rank_sum[s][r]) < min_share_q)) ||
            (emer_rank_ok[s][r] != (ACT_LIMIT_W'(rank_sum[s][r]) < emer_limit_q)));
      end
      subch_mismatch[s] = int'(subch_sum[s]) != ranks_total;
      total += int'(subch_sum[s]);

      // Activates the budget did not permit must be exempt, forced or within the minimum share
      rank_twice[s] = lane[s][0].valid && lane[s][1].valid && lane[s][0].cls == CLS_ACT &&
                      lane[s][1].cls == CLS_ACT && lane[s][0].rank == lane[s][1].rank;
      acts = 0;
      for (int l = 0; l < NUM_PASS; l++) begin
        act_unpermitted[s][l] = 1'b0;
        if (lane[s][l].valid && lane[s][l].cls == CLS_ACT) begin
          acts++;
          act_unpermitted[s][l] = live_q && !lane[s][l].exempt && !lane[s][l].forced &&
              !min_share_ok[s][lane[s][l].rank] &&
              !(rank_ok[s][lane[s][l].rank] && int'(subch_allow[s]) >= acts &&
                int'(chan_allow[s]) >= acts);
        end
      end
    end
    chan_mismatch = int'(chan_sum) != total;
  end

  // ASSERTIONS
  a_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n) !sum_range)
  else $error("rank window sum above %0d", MAX_RANK_SUM);

  a_chan_sum :
  assert property (@(posedge clk) disable iff (!rst_n) !chan_mismatch)
  else $error("channel sum %0d is not the sum of the subchannel sums", chan_sum);

  a_split_headroom :
  assert property (@(posedge clk) disable iff (!rst_n) !split_over)
  else
    $error(
        "chan_allow %0d + %0d above headroom, limit %0d sum %0d",
        chan_allow[0],
        chan_allow[1],
        chan_limit_q,
        chan_sum
    );

  a_split_demand :
  assert property (@(posedge clk) disable iff (!rst_n) !split_short)
  else
    $error(
        "chan_allow %0d %0d below a demand of %0d %0d that the headroom covers",
        chan_allow[0],
        chan_allow[1],
        demand_held[0],
        demand_held[1]
    );

  a_split_contest :
  assert property (@(posedge clk) disable iff (!rst_n) !split_contest)
  else
    $error(
        "chan_allow %0d %0d for demand %0d %0d and priority %0d",
        chan_allow[0],
        chan_allow[1],
        demand_held[0],
        demand_held[1],
        priority_q
    );

  a_split_priority :
  assert property (@(posedge clk) disable iff (!rst_n) !split_order)
  else $error("priority %0d while only subchannel %0d holds its flag", priority_q, flag[1]);

  a_split_flags :
  assert property (@(posedge clk) disable iff (!rst_n) !flag_update)
  else $error("split flags %b, expected %b", flag, flag_expect);

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    a_reserve_tenant :
    assert property (@(posedge clk) disable iff (!rst_n) !tenant_update[s])
    else $error("subchannel %0d reserves tenant %0d, not %0d", s, flag_tenant[s], tenant_expect[s]);

    a_remembered_activate :
    assert property (@(posedge clk) disable iff (!rst_n) !remembered_update[s])
    else
      $error(
          "subchannel %0d flag remembers rank %0d bank %0d, not %0d %0d",
          s,
          flag_rank[s],
          flag_bank[s],
          rank_expect[s],
          bank_expect[s]
      );

    a_allow_range :
    assert property (@(posedge clk) disable iff (!rst_n) !allow_range[s])
    else $error("subchannel %0d allow above %0d", s, ALLOW_MAX);

    a_subch_headroom :
    assert property (@(posedge clk) disable iff (!rst_n) !subch_over[s])
    else $error("subch_allow[%0d] %0d above headroom", s, subch_allow[s]);

    a_subch_sum :
    assert property (@(posedge clk) disable iff (!rst_n) !subch_mismatch[s])
    else $error("subchannel %0d sum is not the sum of its rank sums", s);

    a_one_act_per_rank :
    assert property (@(posedge clk) disable iff (!rst_n) !rank_twice[s])
    else $error("two activates to one rank of subchannel %0d in one cycle", s);

    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      a_rank_permits :
      assert property (@(posedge clk) disable iff (!rst_n) !rank_permit[s][r])
      else $error("rank %0d.%0d permits do not match its sum %0d", s, r, rank_sum[s][r]);
    end

    for (genvar l = 0; l < NUM_PASS; l++) begin : g_lane
      a_act_permitted :
      assert property (@(posedge clk) disable iff (!rst_n) !act_unpermitted[s][l])
      else $error("activate on lane %0d.%0d passed without a budget permit", s, l);
    end
  end

endmodule
