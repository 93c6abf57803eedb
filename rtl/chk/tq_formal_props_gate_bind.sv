// Binds the order, width and refresh-pass properties into tq_gate.
bind tq_gate tq_formal_props_gate u_formal_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .cand        (cand),
    .outcome     (outcome),
    .min_share_ok(budget_if.min_share_ok),
    .tenant_allow(tenant_if.allow),
    .steer_permit(rh_if.permit),
    .hot         (ref_if.hot),
    .sched_accept(sched_accept),
    .phy_valid   (phy_valid),
    .phy_ca0     (phy_ca0),
    .phy_ca1     (phy_ca1),
    .phy_cs      (phy_cs),
    .phy_slot    (phy_slot)
);
