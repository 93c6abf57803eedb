// Binds the urgent refresh properties into tq_ref_guard.
bind tq_ref_guard tq_formal_props_ref #(
    .DEBT_W(DEBT_W)
) u_formal_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .postpone_limit(cfg_if.cfg.postpone_limit),
    .lane          (lane),
    .debt          (debt),
    .urgent        (ref_if.urgent),
    .col_exempt    (ref_if.col_exempt)
);
