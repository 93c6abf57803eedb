// Checks of one tq_pool that the proof of the ring takes as given.
module tq_formal_pool_unit
  import tq_pkg::*;
(
    input logic               clk,
    input logic               started,
    input logic               rst_n,
          tq_formal_pool_view pool
);

  localparam int unsigned SUM_W = ELIMIT_W + 2;

  function automatic logic is_token(input logic valid, input token_t data);
    return valid && data.kind == FLIT_TOKEN;
  endfunction

  // LOAN STATE
  always_comb begin
    if (started) begin
      assert (pool.limit == $signed(ELIMIT_W'(pool.base)) + ELIMIT_W'(pool.excess));
      assert (!(pool.borrowed != '0 && pool.lent != '0));
      assert (pool.claim <= pool.lent);
      assert (pool.borrowed <= pool.max_borrow);
      if (pool.rejoin)
        assert (!pool.holder && pool.claim == '0);
        else assert (pool.excess >= pool.floor_excess);
      assert (pool.floor_excess <= 0 && pool.floor_excess >= -$signed(SUM_W'(2 ** MW_W - 1)));
      assert (pool.excess <= $signed(SUM_W'(POOL_MAX)));
      if (!pool.enable) assert (!pool.holder);

      // idle counter and the lease flags
      assert (pool.lease_seen == (32'(pool.idle) > pool.lease_end));
      assert (pool.restore_seen == (32'(pool.idle) > pool.restore_end));
      if (pool.borrowed != '0) assert (32'(pool.idle) <= pool.lease_end);
      if (pool.lent != '0) assert (32'(pool.idle) <= pool.restore_end);
      if (pool.rejoin) assert (32'(pool.idle) <= pool.regen_end);
      if (pool.issued) assert (pool.active_master && !pool.rejoin);

      // with the registers held, enabling and becoming the active master never happen
      assert ((pool.enable_q || !pool.enable) && (pool.master_q || !pool.active_master));
    end
  end

  // VISIT PIPELINE
  // The token stays in the pipeline and the state holds from the take to the write.
  always_comb begin
    if (started) begin
      if (pool.stage1_visit)
        assert (is_token(pool.stage1_valid, pool.stage1_flit) && pool.idle == '0 &&
                !pool.rejoin && !pool.write);
      if (pool.write) begin
        assert (is_token(pool.stage2_valid, pool.stage2_flit) && pool.idle == IDLE_W'(1) &&
                !pool.rejoin);
        assert (pool.visit_borrowed == pool.borrowed && pool.visit_lent == pool.lent &&
                pool.visit_claim == pool.claim);
        assert (pool.visit_free == pool.stage2_flit.free &&
                pool.visit_recall == pool.stage2_flit.recall);

        // A visit moves budget between the state and the token, never creates it
        assert (pool.excess_next + $signed(
            SUM_W'(pool.free_next)
        ) <= pool.excess + $signed(
            SUM_W'(pool.stage2_flit.free)
        ));
        assert (pool.excess_next >= pool.floor_excess);
        assert (!(pool.borrowed_next != '0 && pool.lent_next != '0));
        assert (pool.claim_next <= pool.lent_next);
      end
    end
  end

  // ARRIVALS AND ISSUE
  always_comb begin
    if (!rst_n) assert (!pool.out_valid);
    if (rst_n) begin
      if (pool.dropped) assert (is_token(pool.in_valid, pool.in_data));
      assert (pool.take == (is_token(pool.in_valid, pool.in_data) && !pool.dropped && pool.enable));
      if (pool.issue)
        assert (pool.active_master && !pool.in_valid && 32'(pool.idle) >= pool.regen_end);
    end
  end

endmodule
