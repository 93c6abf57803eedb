// Binds the activate budget checker into every tq_act_budget.
bind tq_act_budget tq_act_budget_chk #(
    .RANK_SUM_W (RANK_SUM_W),
    .SUBCH_SUM_W(SUBCH_SUM_W),
    .CHAN_SUM_W (CHAN_SUM_W)
) u_act_budget_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane          (issue_if.lane),
    .rank_limit    (limit_if.rank_act_limit),
    .subch_limit   (limit_if.subch_act_limit),
    .chan_limit    (limit_if.chan_act_limit),
    .min_share     (cfg_if.cfg.min_share),
    .emer_limit    (cfg_if.cfg.emer_act_limit),
    .rank_sum      (rank_sum),
    .subch_sum     (subch_sum),
    .chan_sum      (chan_sum),
    .demand        (cand_if.demand_act),
    .cand          (cand_if.cand),
    .split_out     (issue_if.split_out),
    .split_clear   (issue_if.split_clear),
    .split_priority(tenant_if.split_priority),
    .flag          (tenant_if.reserve),
    .flag_tenant   (tenant_if.reserve_tenant),
    .flag_rank     (u_split.flag_rank_q),
    .flag_bank     (u_split.flag_bank_q),
    .rank_ok       (budget_if.rank_ok),
    .min_share_ok  (budget_if.min_share_ok),
    .emer_rank_ok  (budget_if.emer_rank_ok),
    .subch_allow   (budget_if.subch_allow),
    .chan_allow    (budget_if.chan_allow)
);
