// Binds the gate checker into tq_gate.
bind tq_gate tq_gate_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cand        (cand),
    .col_exempt  (col_exempt),
    .min_share_ok(budget_if.min_share_ok),
    .credit_ok   (ecredit_if.permit),
    .credit_out  (issue_if.credit_out),
    .other_out   (issue_if.other_out),
    .tenant_allow(tenant_if.allow),
    .chan_allow  (budget_if.chan_allow),
    .tenant_out  (issue_if.tenant_out),
    .split_out   (issue_if.split_out),
    .outcome     (outcome),
    .lane        (lane),
    .sched_accept(sched_accept),
    .phy_valid   (phy_valid),
    .phy_ca0     (phy_ca0),
    .phy_ca1     (phy_ca1),
    .phy_cs      (phy_cs),
    .phy_slot    (phy_slot)
);
