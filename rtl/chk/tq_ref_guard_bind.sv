// Binds the refresh guard checker into tq_ref_guard.
bind tq_ref_guard tq_ref_guard_chk #(
    .DEBT_W(DEBT_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .postpone_limit(cfg_if.cfg.postpone_limit),
    .pullin_limit  (cfg_if.cfg.pullin_limit),
    .pullin_timeout(cfg_if.cfg.pullin_timeout),
    .raaimt        (cfg_if.cfg.raaimt),
    .raammt        (cfg_if.cfg.raammt),
    .hot_level     (rh_if.hot_level),
    .lane          (lane),
    .stalled       (stalled),
    .debt          (debt),
    .raa_count     (raa_count),
    .col_exempt    (ref_if.col_exempt),
    .act_block     (ref_if.act_block),
    .pullin        (ref_if.pullin),
    .urgent        (ref_if.urgent),
    .rfm_req       (ref_if.rfm_req),
    .hot           (ref_if.hot),
    .mmt_reach     (ref_if.mmt_reach),
    .mmt_bank      (ref_if.mmt_bank)
);
