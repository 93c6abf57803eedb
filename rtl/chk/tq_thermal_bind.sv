// Binds the thermal checker into tq_thermal.
bind tq_thermal tq_thermal_chk u_thermal_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .filter        (cfg_if.cfg.emer_filter),
    .synced        (u_emer.synced),
    .emergency     (therm_if.emergency),
    .emergency_rise(therm_if.emergency_rise),
    .step          (therm_if.step),
    .step_change   (therm_if.step_change),
    .capped        (capped),
    .offered       (issue_if.offered),
    .pd_req        (therm_if.pd_req)
);
