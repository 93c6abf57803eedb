// Binds the energy estimator checker into tq_energy_est.
bind tq_energy_est tq_energy_est_chk u_energy_est_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .period_end       (cfg_if.period_end),
    .low_request      (u_conv.total_valid_q),
    .high_request     (u_conv.high_due_q),
    .cmd_low_request  (u_conv.cmd_low_due_q),
    .cmd_high_request (u_conv.cmd_high_due_q),
    .power_request    (u_conv.mean_valid_q),
    .cmd_power_request(u_conv.cmd_mean_valid_q),
    .mult_in_valid    (u_conv.mult_in_valid),
    .mult_in_tag      (u_conv.mult_in_pass),
    .mult_out_valid   (u_conv.mult_out_valid),
    .mult_out_tag     (u_conv.mult_out_tag),
    .est_valid        (energy_if.est_valid),
    .est_mw           (energy_if.est_mw),
    .est_cmd_mw       (energy_if.est_cmd_mw)
);
