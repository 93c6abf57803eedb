// Checks at the ports of one tq_pool, against histories of its own.
module tq_formal_pool_ports
  import tq_pkg::*;
(
    input logic               clk,
    input logic               started,
    input logic               rst_n,
          tq_formal_pool_view pool
);

  localparam int unsigned HIST = 3;

  function automatic logic is_token(input logic valid, input token_t data);
    return valid && data.kind == FLIT_TOKEN;
  endfunction

  // HISTORY
  logic                                    was_running;
  logic        [    HIST-1:0]              kept_before;  // 1 to 3 cycles ago
  logic        [    HIST-1:0]              foreign_before;
  logic        [    HIST-1:0]              issued_before;
  logic        [    HIST-1:0][ FLIT_W-1:0] flit_before;
  logic        [    HIST-1:0][EPOCH_W-1:0] issue_epoch_before;
  logic                                    rejoin_before;
  logic                                    in_use_before;
  logic                                    written_before;
  logic        [  POOL_W-1:0]              borrowed_before;
  logic        [  LENT_W-1:0]              lent_before;
  logic        [  IDLE_W-1:0]              idle_before;
  logic                                    issue_before;
  logic                                    second_token_before;
  logic signed [ELIMIT_W-1:0]              limit_before;
  logic                                    first_dropped;
  logic                                    started_before;
  pool_event_t                             events_before;  // what the unit saw in the cycle before
  pool_state_t                             state_before;
  logic                                    kept;
  logic                                    foreign;

  assign kept    = rst_n && is_token(pool.in_valid, pool.in_data) && !pool.dropped;
  assign foreign = rst_n && pool.in_valid && !is_token(pool.in_valid, pool.in_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_before    <= '0;
      foreign_before <= '0;
      issued_before  <= '0;
      first_dropped  <= 1'b0;
    end else begin
      kept_before    <= {kept_before[HIST-2:0], kept};
      foreign_before <= {foreign_before[HIST-2:0], foreign};
      issued_before  <= {issued_before[HIST-2:0], pool.issue};
      if (pool.dropped && pool.rejoin && !pool.active_master) first_dropped <= 1'b1;
    end
    flit_before           <= {flit_before[HIST-2:0], pool.in_data};
    issue_epoch_before    <= {issue_epoch_before[HIST-2:0], pool.issue_epoch};
    was_running           <= started && rst_n;
    rejoin_before         <= pool.rejoin;
    in_use_before         <= pool.rejoin || pool.enable || pool.holder;
    written_before        <= pool.write;
    borrowed_before       <= pool.borrowed;
    lent_before           <= pool.lent;
    idle_before           <= pool.idle;
    issue_before          <= rst_n && pool.issue;
    second_token_before   <= is_token(pool.in_valid, pool.in_data) && first_dropped &&
                             !pool.active_master;
    limit_before          <= pool.limit;
    started_before        <= started;

    state_before          <= '0;
    state_before.borrowed <= pool.borrowed;
    state_before.lent     <= pool.lent;
    state_before.limit    <= pool.limit;
    state_before.rejoin   <= pool.rejoin;
    state_before.drain    <= !pool.enable && pool.holder;

    events_before         <= '0;
    if (rst_n) begin
      events_before.token           <= is_token(pool.in_valid, pool.in_data);
      events_before.unknown         <= pool.in_valid && !is_token(pool.in_valid, pool.in_data);
      events_before.dropped         <= pool.dropped;
      events_before.lend            <= pool.lend;
      events_before.borrow          <= pool.borrow;
      events_before.recall          <= pool.recall;
      events_before.expiry          <= pool.expiry && pool.borrowed != '0;
      events_before.issue           <= pool.issue;
      events_before.expiry_borrowed <= pool.borrowed;
      events_before.issue_epoch     <= pool.issue_epoch;
    end
  end

  // CHANGES OF STATE
  logic restored;
  logic rejoined;

  assign restored = !written_before && lent_before != '0 && pool.lent == '0;
  assign rejoined = rejoin_before && !pool.rejoin;

  always_comb begin
    if (started && was_running) begin
      if (!written_before) begin
        assert (pool.borrowed == borrowed_before || pool.borrowed == '0);
        assert (pool.lent == lent_before || pool.lent == '0);
      end
      if (restored) assert (32'(idle_before) >= pool.restore_end);
      if (borrowed_before != '0 && pool.borrowed == '0 && !written_before)
        assert (32'(idle_before) >= pool.lease_end);
      if (pool.rejoin) assert (rejoin_before);
      if (rejoined)
        assert (32'(idle_before) >= pool.regen_end || issue_before || second_token_before);
    end
    if (started && !was_running)
      assert (pool.rejoin && !pool.holder && pool.claim == '0 && !pool.issued);
  end

  // RING PORTS
  // A flit is registered only while rst_n is high.
  logic              port_valid_before;
  logic [FLIT_W-1:0] port_data_before;

  always_ff @(posedge clk) begin
    port_valid_before <= rst_n && pool.ring_valid;
    port_data_before  <= pool.ring_data;
  end

  always_comb begin
    if (started) begin
      assert (pool.in_valid == port_valid_before);
      if (pool.in_valid) assert (pool.in_data == port_data_before);
    end
    if (rst_n) begin
      assert (pool.out_valid == pool.out_valid_q && pool.out_data == pool.out_flit);
    end
    if (started) assert (pool.first_dropped_q == first_dropped);

    if (started && rst_n) begin
      if (kept_before[HIST-1])
        assert (is_token(
            pool.out_valid, pool.out_data
        ) && pool.out_data[FLIT_W-FLIT_TYPE_W-1-:EPOCH_W] ==
            flit_before[HIST-1][FLIT_W-FLIT_TYPE_W-1-:EPOCH_W]);
      if (issued_before[HIST-1])
        assert (is_token(
            pool.out_valid, pool.out_data
        ) && pool.out_data[FLIT_W-FLIT_TYPE_W-1-:EPOCH_W] == issue_epoch_before[HIST-1]);
      if (foreign_before[HIST-1]) assert (pool.out_valid && pool.out_data == flit_before[HIST-1]);
      if (!kept_before[HIST-1] && !issued_before[HIST-1] && !foreign_before[HIST-1])
        assert (!pool.out_valid);
    end

    // The pipeline holds what the history gives even in a cycle with rst_n low
    if (started) begin
      for (int k = 0; k < HIST; k++)
      assert (32'(kept_before[k]) + 32'(foreign_before[k]) + 32'(issued_before[k]) <= 1);
      assert (pool.stage1_valid == (kept_before[0] || foreign_before[0] || issued_before[0]));
      assert (pool.stage2_valid == (kept_before[1] || foreign_before[1] || issued_before[1]));
      assert (pool.out_valid_q == (kept_before[2] || foreign_before[2] || issued_before[2]));
      if (kept_before[0] || foreign_before[0]) assert (pool.stage1_flit == flit_before[0]);
      if (kept_before[1] || foreign_before[1]) assert (pool.stage2_flit == flit_before[1]);
      if (issued_before[0]) assert (pool.stage1_flit.free == '0 && pool.stage1_flit.recall == '0);
      if (issued_before[1]) assert (pool.stage2_flit.free == '0 && pool.stage2_flit.recall == '0);
      if (!(kept_before[0] || issued_before[0])) assert (!pool.stage1_visit);
      if (!(kept_before[1] || issued_before[1])) assert (!pool.write);
    end
  end

  // LOOP AND STATISTICS PORTS
  logic [MW_W-1:0] clipped;

  always_comb begin
    if (limit_before < 0) clipped = '0;
    else if (limit_before > $signed(ELIMIT_W'(2 ** MW_W - 1))) clipped = '1;
    else clipped = MW_W'(limit_before);

    if (started && rst_n && was_running) begin
      assert (pool.limit_out == clipped);
      assert (pool.in_use_out == in_use_before);
      assert (pool.rejoin_out == rejoin_before);
    end
    // Events and state leave from registers, one cycle after the unit has them
    if (started && started_before) begin
      assert (pool.state.borrowed == state_before.borrowed && pool.state.lent == state_before.lent);
      assert (pool.state.limit == state_before.limit && pool.state.rejoin == state_before.rejoin);
      assert (pool.state.drain == state_before.drain);
    end
    if (started && was_running) begin
      assert (pool.events.token == events_before.token &&
              pool.events.unknown == events_before.unknown);
      assert (pool.events.dropped == events_before.dropped &&
              pool.events.issue == events_before.issue);
      assert (pool.events.lend == events_before.lend && pool.events.borrow == events_before.borrow);
      assert (pool.events.recall == events_before.recall &&
              pool.events.expiry == events_before.expiry);
      if (pool.events.expiry) assert (pool.events.expiry_borrowed == events_before.expiry_borrowed);
      if (pool.events.issue) assert (pool.events.issue_epoch == events_before.issue_epoch);
    end
    if (started && !was_running) assert (pool.events == '0);
  end

endmodule
