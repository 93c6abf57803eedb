// Binds the activate spacing properties into every tq_faw_track.
bind tq_faw_track tq_formal_props_faw u_formal_props (
    .clk   (clk),
    .rst_n (rst_n),
    .tfaw  (cfg_if.cfg.tfaw),
    .trrd_s(cfg_if.cfg.trrd_s),
    .trrd_l(cfg_if.cfg.trrd_l),
    .lane  (issue_if.lane)
);
