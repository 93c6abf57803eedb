// Binds the pool properties into every tq_pool, ahead of its boundary registers.
bind tq_pool tq_formal_props_pool u_formal_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg         (cfg_if.cfg),
    .flit_valid  (in_valid_q),
    .flit_data   (in_flit_q),
    .ring_valid_o(ring_valid_o),
    .ring_data_o (ring_data_o),
    .limit       (pool_if.limit),
    .in_use      (pool_if.in_use),
    .rejoin      (pool_if.rejoin),
    .events      (events),
    .state       (state)
);
