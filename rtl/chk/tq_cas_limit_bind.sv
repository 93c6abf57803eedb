// Binds the credit checker into every tq_cas_limit.
bind tq_cas_limit tq_cas_limit_chk #(
    .CREDIT_W(CREDIT_W)
) u_cas_limit_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane          (issue_if.lane),
    .rd_rate       (limit_if.rd_rate),
    .wr_rate       (limit_if.wr_rate),
    .rd_depth      (cfg_if.cfg.rd_depth),
    .wr_depth      (cfg_if.cfg.wr_depth),
    .emer_rd_rate  (cfg_if.cfg.emer_rd_rate),
    .emer_wr_rate  (cfg_if.cfg.emer_wr_rate),
    .emergency     (therm_if.emergency),
    .rd_credit     (rd_credit),
    .wr_credit     (wr_credit),
    .emer_rd_credit(emer_rd_credit),
    .emer_wr_credit(emer_wr_credit),
    .rd_allow      (cas_if.rd_allow),
    .wr_allow      (cas_if.wr_allow),
    .emer_rd_allow (cas_if.emer_rd_allow),
    .emer_wr_allow (cas_if.emer_wr_allow)
);
