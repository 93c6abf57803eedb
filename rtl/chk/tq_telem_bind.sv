// Binds the telemetry checker into tq_telem.
bind tq_telem tq_telem_chk u_telem_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pwr_checked     (pwr_valid_q),
    .temp_checked    (temp_valid_q),
    .temp_dimm       (temp_dimm_q),
    .pwr_used        (pwr_used),
    .temp_used       (temp_used),
    .pwr_valid       (telem_if.pwr_valid),
    .temp_valid      (telem_if.temp_valid),
    .pwr_src         (telem_if.pwr_src),
    .src_switch      (telem_if.src_switch),
    .fallback        (telem_if.fallback),
    .temp_lost       (telem_if.temp_lost),
    .pt_reject       (telem_if.pt_reject),
    .tt_reject       (telem_if.tt_reject),
    .pwr_graph_valid (u_pwr_filter.u_graph.valid1_q),
    .pwr_graph_x     (u_pwr_filter.u_graph.x1_q),
    .pwr_product     (u_pwr_filter.u_graph.product),
    .temp_graph_valid(u_temp_filter.u_graph.valid1_q),
    .temp_graph_x    (u_temp_filter.u_graph.x1_q),
    .temp_product    (u_temp_filter.u_graph.product)
);
