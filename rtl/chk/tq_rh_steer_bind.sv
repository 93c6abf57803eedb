// Binds the steering checker into tq_rh_steer.
bind tq_rh_steer tq_rh_steer_chk u_rh_steer_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .mode_req  (cfg_if.cfg.mode[tq_pkg::MODE_RH_STEER]),
    .hot_req   (cfg_if.cfg.rh_hot),
    .gap_req   (cfg_if.cfg.rh_gap),
    .burst     (cfg_if.cfg.rh_burst),
    .bucket_end(cfg_if.bucket_end),
    .hot_pass  (issue_if.hot_pass),
    .tokens    (tokens_q),
    .count     (count_q),
    .permit    (rh_if.permit),
    .hot_level (rh_if.hot_level),
    .in_force  (rh_if.in_force),
    .gap       (rh_if.gap),
    .dropped   (rh_if.dropped)
);
