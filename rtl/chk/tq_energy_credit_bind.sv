// Binds the energy credit checker into tq_energy_credit.
bind tq_energy_credit tq_energy_credit_chk u_energy_credit_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .lane       (issue_if.lane),
    .credit_out (issue_if.credit_out),
    .other_out  (issue_if.other_out),
    .ew_act     (cfg_if.cfg.ew_act),
    .ew_rd      (cfg_if.cfg.ew_rd),
    .ew_wr      (cfg_if.cfg.ew_wr),
    .ew_ref_ab  (cfg_if.cfg.ew_ref_ab),
    .ew_ref_sb  (cfg_if.cfg.ew_ref_sb),
    .depth      (cfg_if.cfg.credit_depth),
    .in_force   (ecredit_if.in_force),
    .refill     (ecredit_if.refill),
    .permit     (ecredit_if.permit),
    .level      (ecredit_if.level),
    .credit_held(ecredit_if.credit_held)
);
