// Binds the command tap checker.
bind tq_cmd_tap tq_cmd_tap_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sched_valid  (sched_valid),
    .sched_ca0    (sched_ca0),
    .sched_ca1    (sched_ca1),
    .sched_cs     (sched_cs),
    .sched_slot   (sched_slot),
    .sched_class  (sched_class),
    .tenant_map   (cfg_if.cfg.tenant_map),
    .cand         (cand_if.cand),
    .now          (cand_if.now),
    .demand_act   (cand_if.demand_act),
    .demand_tenant(cand_if.demand_tenant)
);
