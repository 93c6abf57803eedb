// Rolling activate budgets per rank, subchannel and channel, with the permits of the next cycle.
module tq_act_budget
  import tq_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          tq_cfg_if.unit      cfg_if,
          tq_issue_if.unit    issue_if,
          tq_limit_if.unit    limit_if,
          tq_cand_if.unit     cand_if,
          tq_tenant_if.budget tenant_if,
          tq_budget_if.budget budget_if
);

  // Sized for one activate per rank and two per subchannel in every cycle of 256-cycle buckets
  localparam int unsigned MAX_BUCKET_LEN = 256;
  localparam int unsigned RANK_COUNT_W = $clog2(MAX_BUCKET_LEN + 1);
  localparam int unsigned RANK_SUM_W = $clog2(NUM_BUCKETS * MAX_BUCKET_LEN + 1);
  localparam int unsigned SUBCH_COUNT_W = RANK_COUNT_W + 1;
  localparam int unsigned SUBCH_SUM_W = RANK_SUM_W + 1;
  localparam int unsigned CHAN_COUNT_W = RANK_COUNT_W + 2;
  localparam int unsigned CHAN_SUM_W = RANK_SUM_W + 2;
  localparam int unsigned SUBCH_MAX_ADD = NUM_PASS;
  localparam int unsigned CHAN_MAX_ADD = NUM_SUBCH * NUM_PASS;
  localparam int unsigned SUBCH_ADD_W = $clog2(SUBCH_MAX_ADD + 1);
  localparam int unsigned CHAN_ADD_W = $clog2(CHAN_MAX_ADD + 1);
  localparam logic [ACT_LIMIT_W-1:0] ALLOW_MAX = ACT_LIMIT_W'(NUM_PASS);

  // LANE DECODE
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0] lane_act;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] rank_add;
  logic [NUM_SUBCH-1:0][SUBCH_ADD_W-1:0] subch_add;
  logic [CHAN_ADD_W-1:0] chan_add;
  logic [NUM_SUBCH-1:0] split_withheld;
  logic [NUM_SUBCH-1:0][TENANT_W-1:0] split_tenant;
  logic [NUM_SUBCH-1:0][RANK_W-1:0] split_rank;
  logic [NUM_SUBCH-1:0][BANK_W-1:0] split_bank;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][RANK_W-1:0] cand_rank;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][BANK_W-1:0] cand_bank;
  logic [NUM_SUBCH-1:0] act_passed;

  always_comb begin
    chan_add = '0;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      subch_add[s] = '0;
      rank_add[s]  = '0;
      for (int unsigned l = 0; l < NUM_PASS; l++) begin
        lane_act[s][l] = issue_if.lane[s][l].valid && (issue_if.lane[s][l].cls == CLS_ACT);
        if (lane_act[s][l]) rank_add[s][issue_if.lane[s][l].rank] = 1'b1;
        subch_add[s] += SUBCH_ADD_W'(lane_act[s][l]);
        chan_add += CHAN_ADD_W'(lane_act[s][l]);
      end
      act_passed[s]     = |lane_act[s];
      split_withheld[s] = |issue_if.split_out[s];
    end
  end

  // Tenant, rank and bank of the first split withhold in offer order, kept by an armed flag
  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned c = 0; c < NUM_CAND; c++) begin
        cand_rank[s][c] = cand_if.cand[s][c].rank;
        cand_bank[s][c] = {cand_if.cand[s][c].bg, cand_if.cand[s][c].ba};
      end
      split_tenant[s] = '0;
      split_rank[s]   = '0;
      split_bank[s]   = '0;
      for (int c = NUM_CAND - 1; c >= 0; c--) begin
        if (issue_if.split_out[s][c]) begin
          split_tenant[s] = cand_if.cand[s][c].tenant;
          split_rank[s]   = cand_rank[s][c];
          split_bank[s]   = cand_bank[s][c];
        end
      end
    end
  end

  // RANK WINDOWS
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][1:0][RANK_SUM_W-1:0] rank_next;
  // The sums are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][RANK_SUM_W-1:0] rank_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      tq_act_window #(
          .MAX_ADD(1),
          .ADD_W  (1),
          .COUNT_W(RANK_COUNT_W),
          .SUM_W  (RANK_SUM_W)
      ) u_window (
          .clk       (clk),
          .rst_n     (rst_n),
          .bucket_end(cfg_if.bucket_end),
          .add       (rank_add[s][r]),
          .sum_next  (rank_next[s][r]),
          .sum       (rank_sum[s][r])
      );
    end
  end

  // SUBCHANNEL AND CHANNEL WINDOWS
  logic [NUM_SUBCH-1:0][SUBCH_MAX_ADD:0][SUBCH_SUM_W-1:0] subch_next;
  logic [CHAN_MAX_ADD:0][CHAN_SUM_W-1:0] chan_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SUBCH-1:0][SUBCH_SUM_W-1:0] subch_sum;
  logic [CHAN_SUM_W-1:0] chan_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch_window
    tq_act_window #(
        .MAX_ADD(SUBCH_MAX_ADD),
        .ADD_W  (SUBCH_ADD_W),
        .COUNT_W(SUBCH_COUNT_W),
        .SUM_W  (SUBCH_SUM_W)
    ) u_window (
        .clk       (clk),
        .rst_n     (rst_n),
        .bucket_end(cfg_if.bucket_end),
        .add       (subch_add[s]),
        .sum_next  (subch_next[s]),
        .sum       (subch_sum[s])
    );
  end

  tq_act_window #(
      .MAX_ADD(CHAN_MAX_ADD),
      .ADD_W  (CHAN_ADD_W),
      .COUNT_W(CHAN_COUNT_W),
      .SUM_W  (CHAN_SUM_W)
  ) u_chan_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .bucket_end(cfg_if.bucket_end),
      .add       (chan_add),
      .sum_next  (chan_next),
      .sum       (chan_sum)
  );

  // RANK PERMITS PER OUTCOME
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][1:0] rank_ok_next;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][1:0] min_share_next;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][1:0] emer_next;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          rank_ok_next[s][r][k] = ACT_LIMIT_W'(rank_next[s][r][k]) < limit_if.rank_act_limit[s][r];
          min_share_next[s][r][k] = ACT_LIMIT_W'(rank_next[s][r][k]) < cfg_if.cfg.min_share;
          emer_next[s][r][k] = ACT_LIMIT_W'(rank_next[s][r][k]) < cfg_if.cfg.emer_act_limit;
        end
      end
    end
  end

  // SUBCHANNEL PERMITS PER OUTCOME
  logic [NUM_SUBCH-1:0][SUBCH_MAX_ADD:0][ALLOW_W-1:0] subch_allow_next;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned k = 0; k <= SUBCH_MAX_ADD; k++) begin
        logic [ACT_LIMIT_W-1:0] sum;
        sum = ACT_LIMIT_W'(subch_next[s][k]);
        subch_allow_next[s][k] = ALLOW_W'(limit_room(limit_if.subch_act_limit[s], sum, ALLOW_MAX));
      end
    end
  end

  // CHANNEL SPLIT
  logic [NUM_SUBCH-1:0][ALLOW_W-1:0] chan_allow;
  logic split_priority;
  logic [NUM_SUBCH-1:0] split_flag;
  logic [NUM_SUBCH-1:0][TENANT_W-1:0] split_flag_tenant;

  tq_act_split #(
      .MAX_ADD(CHAN_MAX_ADD),
      .ADD_W  (CHAN_ADD_W),
      .SUM_W  (CHAN_SUM_W)
  ) u_split (
      .clk           (clk),
      .rst_n         (rst_n),
      .chan_limit    (limit_if.chan_act_limit),
      .sum_next      (chan_next),
      .add           (chan_add),
      .demand        (cand_if.demand_act),
      .split_withheld(split_withheld),
      .split_tenant  (split_tenant),
      .split_rank    (split_rank),
      .split_bank    (split_bank),
      .split_clear   (issue_if.split_clear),
      .cand_rank     (cand_rank),
      .cand_bank     (cand_bank),
      .act_passed    (act_passed),
      .chan_allow    (chan_allow),
      .priority_subch(split_priority),
      .flag          (split_flag),
      .flag_tenant   (split_flag_tenant)
  );

  // Every tenant split of this cycle takes the same priority and the same reservations
  assign tenant_if.split_priority = split_priority;
  assign tenant_if.reserve        = split_flag;
  assign tenant_if.reserve_tenant = split_flag_tenant;

  // PERMIT FLOPS
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] rank_ok_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] min_share_ok_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] emer_rank_ok_q;
  logic [NUM_SUBCH-1:0][  ALLOW_W-1:0] subch_allow_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_ok_q      <= '0;
      min_share_ok_q <= '0;
      emer_rank_ok_q <= '0;
      subch_allow_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        for (int unsigned r = 0; r < NUM_RANKS; r++) begin
          rank_ok_q[s][r]      <= rank_ok_next[s][r][rank_add[s][r]];
          min_share_ok_q[s][r] <= min_share_next[s][r][rank_add[s][r]];
          emer_rank_ok_q[s][r] <= emer_next[s][r][rank_add[s][r]];
        end
        subch_allow_q[s] <= subch_allow_next[s][subch_add[s]];
      end
    end
  end

  assign budget_if.rank_ok      = rank_ok_q;
  assign budget_if.min_share_ok = min_share_ok_q;
  assign budget_if.emer_rank_ok = emer_rank_ok_q;
  assign budget_if.subch_allow  = subch_allow_q;
  assign budget_if.chan_allow   = chan_allow;

endmodule
