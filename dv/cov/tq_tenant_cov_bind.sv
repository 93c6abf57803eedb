// Binds the tenant cover probe into tq_decide in the RTL simulations of tb_top.
bind tq_decide tq_tenant_cov_probe u_tenant_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit       (cfg_if.commit),
    .tenant_mode  (cfg_if.cfg.mode[tq_pkg::MODE_TENANT]),
    .tenant_map   (cfg_if.cfg.tenant_map),
    .demand_tenant(cand_if.demand_tenant),
    .allow        (tenant_if.allow),
    .reached      (tenant_if.reached),
    .limit        (u_tenant.limit),
    .split_out    (issue_if.split_out),
    .lane         (issue_if.lane)
);
