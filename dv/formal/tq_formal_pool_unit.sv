// Checks of one tq_pool at its ports, with lemmas on its idle counter and pipeline.
module tq_formal_pool_unit
  import tq_pkg::*;
#(
    parameter int unsigned SUM_W  = ELIMIT_W + 2,
    parameter int unsigned AGE_W  = 8,
    parameter bit          LEMMAS = 1'b1           // the unit state below is that of a tq_pool
) (
    input logic clk,
    input logic started,
    input logic rst_n,

    // Pool registers
    input logic [   MW_W-1:0] base,
    input logic [   MW_W-1:0] floor,
    input logic [ POOL_W-1:0] max_borrow,
    input logic               enable,
    input logic               active_master,
    input logic [LEASE_W-1:0] lease,
    input logic [ROUND_W-1:0] round,

    // Ring ports and the pool interface
    input logic                   in_valid,
    input logic      [FLIT_W-1:0] in_data,
    input logic                   out_valid,
    input logic      [FLIT_W-1:0] out_data,
          tq_pool_if              pool_if,

    // Unit state that the lemmas name
    input logic [IDLE_W-1:0]             unit_idle,
    input logic                          unit_lease_seen,
    input logic                          unit_restore_seen,
    input logic                          unit_first_dropped,
    input logic                          unit_enable,
    input logic                          unit_master,
    input logic                          unit_issued,
    input logic [LENT_W-1:0]             unit_claim,          // state.claim is cut to 13 bits
    input logic [       2:0]             unit_valid,          // pipeline stages
    input logic [       1:0]             unit_visit,
    input logic [       1:0][FLIT_W-1:0] unit_flit,

    // What the ring checks use
    output logic kept,
    output logic issued,
    output logic [2:0] kept_before,  // 1 to 3 cycles ago
    output logic [2:0] issued_before,
    output logic [2:0][FLIT_W-1:0] flit_before,
    output logic signed [SUM_W-1:0] excess,  // E - PWR_LIMIT
    output logic [AGE_W-1:0] idle,  // Q as the notes define it, saturating
    output logic dropped_first
);

  localparam int unsigned HIST = 3;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  function automatic logic is_token(input logic valid, input token_t data);
    return valid && data.kind == FLIT_TOKEN;
  endfunction

  function automatic logic [POOL_W-1:0] free_of(input logic valid, input token_t data);
    return is_token(valid, data) ? data.free : '0;
  endfunction

  function automatic logic [EPOCH_W-1:0] epoch_of(input token_t data);
    return data.epoch;
  endfunction

  pool_state_t state;
  pool_event_t events;

  assign state  = pool_if.state;
  assign events = pool_if.events;

  // TOKENS INSIDE THE UNIT
  // A token is inside the unit from its arrival until three cycles later, unless the unit drops
  // it or is reset. A token the master issues is inside it for three cycles with no free budget.
  logic                         foreign;
  logic [HIST-1:0]              foreign_before;
  logic [HIST-1:0][EPOCH_W-1:0] issue_epoch_before;

  assign kept    = rst_n && is_token(in_valid, in_data) && !events.dropped;
  assign foreign = rst_n && in_valid && !is_token(in_valid, in_data);
  assign issued  = rst_n && events.issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_before    <= '0;
      foreign_before <= '0;
      issued_before  <= '0;
    end else begin
      kept_before    <= {kept_before[HIST-2:0], kept};
      foreign_before <= {foreign_before[HIST-2:0], foreign};
      issued_before  <= {issued_before[HIST-2:0], issued};
    end
    flit_before        <= {flit_before[HIST-2:0], in_data};
    issue_epoch_before <= {issue_epoch_before[HIST-2:0], events.issue_epoch};
  end

  // IDLE COUNTER AND REJOIN DROP
  // Counted from the ports as the notes give it. With the registers held, enabling and becoming
  // the active master happen only at power-up.
  logic take;
  logic rejoin_drop;

  assign take        = kept && enable;
  assign rejoin_drop = rst_n && events.dropped && state.rejoin && !active_master;

  always_ff @(posedge clk) begin
    if (!rst_n || take || issued || rejoin_drop) idle <= '0;
    else if (idle != AGE_MAX) idle <= idle + 1'b1;

    if (!rst_n) dropped_first <= 1'b0;
    else if (rejoin_drop) dropped_first <= 1'b1;
  end

  // HISTORY
  logic started_before;
  logic was_running;
  logic in_use_before;
  logic rejoin_before;
  logic [POOL_W-1:0] borrowed_before;
  logic [LENT_W-1:0] lent_before;
  logic [POOL_W-1:0] claim_before;
  logic signed [ELIMIT_W-1:0] limit_before;
  logic signed [SUM_W-1:0] excess_before;
  logic [AGE_W-1:0] idle_before;
  logic second_token;  // a token came to a unit in rejoin that had dropped one
  logic issued_last;

  always_ff @(posedge clk) begin
    started_before  <= started;
    was_running     <= started && rst_n;
    in_use_before   <= state.rejoin || enable || state.drain;
    rejoin_before   <= state.rejoin;
    borrowed_before <= state.borrowed;
    lent_before     <= state.lent;
    claim_before    <= state.claim;
    limit_before    <= state.limit;
    excess_before   <= excess;
    idle_before     <= idle;
    second_token    <= is_token(in_valid, in_data) && dropped_first && !active_master;
    issued_last     <= issued;
  end

  // CHECKS
  logic signed [SUM_W-1:0] effective;
  logic signed [SUM_W-1:0] floor_excess;  // E - PWR_LIMIT at the floor, as in rejoin
  logic signed [SUM_W-1:0] rise;
  logic signed [SUM_W-1:0] available;  // excess_before, what may return, and the token's budget
  logic        [ MW_W-1:0] clipped;
  logic                    holder;
  logic                    written;  // a visit wrote the state at the end of the cycle before
  logic                    restored;
  logic                    rejoined;

  always_comb begin
    effective = SUM_W'($signed(state.limit));
    holder    = state.borrowed != '0 || state.lent != '0;

    floor_excess = $signed(SUM_W'((floor < base) ? floor : base)) - $signed(SUM_W'(base));
    if (state.rejoin) excess = floor_excess;
    else excess = $signed(SUM_W'(state.borrowed)) - $signed(SUM_W'(state.lent));

    // Only leaving rejoin and the return of lent budget raise E with no token
    written  = (kept_before[HIST-1] && enable) || issued_before[HIST-1];
    restored = !written && lent_before != '0 && state.lent == '0;
    rejoined = rejoin_before && !state.rejoin;
    if (rejoined) rise = -excess_before;
    else if (restored) rise = $signed(SUM_W'(lent_before));
    else rise = '0;
    available = excess_before + rise +
        $signed(SUM_W'(free_of(kept_before[HIST-1], flit_before[HIST-1])));

    if (limit_before < 0) clipped = '0;
    else if (limit_before > $signed(ELIMIT_W'(65535))) clipped = '1;
    else clipped = MW_W'(limit_before);

    if (!rst_n) assert (!out_valid);

    if (rst_n) begin
      // arrivals as the statistics count them
      assert (events.token == is_token(in_valid, in_data));
      assert (events.unknown == foreign);
      if (events.dropped) assert (events.token);
      if (events.issue)
        assert (active_master && !in_valid && 32'(idle) >= 32'(lease) + 2 * 32'(round));
    end

    // state as the notes define it
    if (started) begin
      assert (effective == $signed(SUM_W'(base)) + excess);
      assert (!(state.borrowed != '0 && state.lent != '0));
      assert (LENT_W'(state.claim) <= state.lent);
      assert (state.borrowed <= max_borrow);
      if (state.rejoin) begin
        assert (!holder);
      end else begin
        assert (effective >= $signed(SUM_W'(floor)));
        assert (excess >= floor_excess);
        assert (state.drain == (!enable && holder));
      end
      if (!enable) assert (!holder);

      // loans end on time
      if (state.borrowed != '0) assert (32'(idle) <= 32'(lease));
      if (state.lent != '0) assert (32'(idle) <= 32'(lease) + 32'(round));
    end

    // between visits the loans only end, lent budget returns only a round after the lease, and
    // rejoin starts only at reset and ends only as the notes give it
    if (started && !was_running) assert (state.rejoin && !holder && state.claim == '0);

    // E rises by no more than the free budget of the token visited, even when reset drops the
    // token on its way out
    if (started && was_running) assert (excess <= available);
    if (started && started_before) begin
      if (!written) begin
        assert (state.borrowed == borrowed_before || state.borrowed == '0);
        assert (state.lent == lent_before || state.lent == '0);
        assert (state.claim == claim_before || state.claim == '0);
      end
      if (restored && was_running) assert (32'(idle_before) >= 32'(lease) + 32'(round));
      if (state.rejoin && !rejoin_before) assert (!was_running);
      if (rejoined && was_running)
        assert (32'(idle_before) >= 32'(lease) + 2 * 32'(round) || issued_last || second_token);
    end

    if (rst_n && was_running) begin
      // the loop's limit is E of the cycle before, clipped, and in use and rejoin go with it
      assert (pool_if.limit == clipped);
      assert (pool_if.in_use == in_use_before);
      assert (pool_if.rejoin == rejoin_before);

      // every other change of E is a move with the token that leaves now, which arrived or
      // was issued three cycles ago
      assert (excess + $signed(SUM_W'(free_of(out_valid, out_data))) <= available);
    end

    // a kept or issued token leaves three cycles later with its epoch, and a flit of another
    // type leaves unchanged
    if (started && rst_n) begin
      if (kept_before[HIST-1])
        assert (is_token(
            out_valid, out_data
        ) && epoch_of(
            out_data
        ) == epoch_of(
            flit_before[HIST-1]
        ));
      if (issued_before[HIST-1])
        assert (is_token(out_valid, out_data) && epoch_of(out_data) == issue_epoch_before[HIST-1]);
      if (foreign_before[HIST-1]) assert (out_valid && out_data == flit_before[HIST-1]);
      if (!kept_before[HIST-1] && !issued_before[HIST-1] && !foreign_before[HIST-1])
        assert (!out_valid);
    end
  end

  // HISTORY AS THE PORTS GIVE IT
  always_comb begin
    if (started) begin
      if (!was_running) assert (kept_before == '0 && foreign_before == '0 && issued_before == '0);
      for (int k = 0; k < HIST; k++) begin
        assert (32'(kept_before[k]) + 32'(foreign_before[k]) + 32'(issued_before[k]) <= 1);
        if (kept_before[k]) assert (is_token(1'b1, flit_before[k]));
        if (foreign_before[k]) assert (!is_token(1'b1, flit_before[k]));
        if (issued_before[k]) assert (active_master);
      end

      // a visit runs out of rejoin, in the two cycles after its token was taken or issued
      for (int k = 0; k < HIST - 1; k++) begin
        if ((kept_before[k] && enable) || issued_before[k])
          assert (!state.rejoin && 32'(idle) == k);
      end
    end
  end

  // LEMMAS ON THE UNIT
  // The idle counter, its two flags, the rejoin flags and the pipeline as the ports give them
  always_comb begin
    if (LEMMAS && started) begin
      assert (idle == ((unit_idle > IDLE_W'(AGE_MAX)) ? AGE_MAX : AGE_W'(unit_idle)));
      assert (unit_lease_seen == (32'(idle) > 32'(lease)));
      assert (unit_restore_seen == (32'(idle) > 32'(lease) + 32'(round)));
      assert (unit_first_dropped == dropped_first);
      assert (unit_enable == enable && unit_master == active_master);
      if (unit_issued) assert (active_master && !state.rejoin);
      assert (unit_claim <= state.lent);
      for (int k = 0; k < HIST; k++) begin
        assert (unit_valid[k] == (kept_before[k] || foreign_before[k] || issued_before[k]));
      end
      for (int k = 0; k < HIST - 1; k++) begin
        assert (unit_visit[k] == ((kept_before[k] && enable) || issued_before[k]));
        if (kept_before[k] || foreign_before[k]) assert (unit_flit[k] == flit_before[k]);
        if (issued_before[k])
          assert (is_token(1'b1, unit_flit[k]) && unit_flit[k][2*POOL_W-1:0] == '0);  // F = R = 0
      end
    end
  end

endmodule
