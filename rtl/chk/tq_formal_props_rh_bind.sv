// Binds the hot-activate bound properties into tq_rh_steer.
bind tq_rh_steer tq_formal_props_rh u_formal_props_rh (
    .clk     (clk),
    .rst_n   (rst_n),
    .burst   (cfg_if.cfg.rh_burst),
    .hot_pass(issue_if.hot_pass),
    .permit  (rh_if.permit),
    .in_force(rh_if.in_force),
    .gap     (rh_if.gap),
    .tokens  (tokens_q),
    .count   (count_q)
);
