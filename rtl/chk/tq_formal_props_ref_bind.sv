// Binds the urgent refresh and RAA flag properties into tq_ref_guard.
bind tq_ref_guard tq_formal_props_ref #(
    .DEBT_W(DEBT_W)
) u_formal_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .postpone_limit(cfg_if.cfg.postpone_limit),
    .raaimt        (cfg_if.cfg.raaimt),
    .raammt        (cfg_if.cfg.raammt),
    .hot_level     (rh_if.hot_level),
    .lane          (lane),
    .debt          (debt),
    .urgent        (ref_if.urgent),
    .col_exempt    (ref_if.col_exempt),
    .raa_count     (raa_count),
    .act_block     (ref_if.act_block),
    .rfm_req       (ref_if.rfm_req),
    .hot           (ref_if.hot),
    .mmt_reach     (ref_if.mmt_reach),
    .mmt_bank      (ref_if.mmt_bank)
);
