// Binds the tenant budget checker at tq_decide, where the minimum-share permits are in view.
bind tq_decide tq_tenant_chk u_tenant_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane          (issue_if.lane),
    .min_share_ok  (budget_if.min_share_ok),
    .commit        (cfg_if.commit),
    .bucket_end    (cfg_if.bucket_end),
    .bucket        (cfg_if.bucket),
    .mode_on       (cfg_if.cfg.mode[tq_pkg::MODE_TENANT]),
    .bucket_len    (cfg_if.cfg.bucket_len),
    .ramp_step     (cfg_if.cfg.ramp_act),
    .tenant_map    (cfg_if.cfg.tenant_map),
    .tenant_limit  (cfg_if.cfg.tenant_act_limit),
    .demand        (cand_if.demand_tenant),
    .split_priority(tenant_if.split_priority),
    .limit         (u_tenant.limit),
    .allow         (tenant_if.allow),
    .sum           (tenant_if.sum),
    .reached       (tenant_if.reached)
);
