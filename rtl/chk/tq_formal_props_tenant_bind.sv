// Binds the tenant window properties into tq_decide, which holds the budget and tenant permits.
bind tq_decide tq_formal_props_tenant u_formal_props_tenant (
    .clk         (clk),
    .rst_n       (rst_n),
    .bucket_end  (cfg_if.bucket_end),
    .bucket      (cfg_if.bucket),
    .tenant_mode (cfg_if.cfg.mode[tq_pkg::MODE_TENANT]),
    .bucket_len  (cfg_if.cfg.bucket_len),
    .limit       (u_tenant.limit),
    .min_share_ok(budget_if.min_share_ok),
    .allow       (tenant_if.allow),
    .lane        (issue_if.lane)
);
