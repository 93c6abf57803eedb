// Attaches tq_stats_chk to every tq_stats.
bind tq_stats tq_stats_chk u_stats_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .req              (stats_bus.req),
    .ack              (stats_bus.ack),
    .busy             (busy_q),
    .irq_cause        (stats_bus.irq_cause),
    .log_count        (log_count),
    .log_overflow     (log_overflow),
    .log_drop         (log_drop),
    .pool_expiry      (pool_if.events.expiry),
    .pool_issue       (pool_if.events.issue),
    .reached          (tenant_if.reached),
    .tenant_int_enable(cfg_if.cfg.tenant_int_enable),
    .at_limit         (at_limit_q),
    .rh_in_force      (rh_if.in_force),
    .mmt_reach        (ref_if.mmt_reach),
    .mmt_reached      (mmt_reached_q)
);
