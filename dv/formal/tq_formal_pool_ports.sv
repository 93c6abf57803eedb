// Checks at the ports of one tq_pool, against histories of its own.
module tq_formal_pool_ports
  import tq_pkg::*;
#(
    parameter int unsigned SUM_W = ELIMIT_W + 2
) (
    input logic clk,
    input logic started,
    input logic rst_n,

    // Ring input port, ahead of the input register
    input logic              ring_valid,
    input logic [FLIT_W-1:0] ring_data,

    // Pool registers, held
    input logic [   MW_W-1:0] base,
    input logic [   MW_W-1:0] floor,
    input logic [ POOL_W-1:0] max_borrow,
    input logic               enable,
    input logic               active_master,
    input logic [LEASE_W-1:0] lease,
    input logic [ROUND_W-1:0] round,

    // Ports, with the flit of the input register that the unit decides on
    input logic                     in_valid,
    input logic        [FLIT_W-1:0] in_data,
    input logic                     out_valid,
    input logic        [FLIT_W-1:0] out_data,
    input logic        [  MW_W-1:0] limit_out,
    input logic                     in_use_out,
    input logic                     rejoin_out,
    input pool_event_t              events,
    input pool_state_t              state,

    // Unit state
    input logic        [  IDLE_W-1:0] idle,
    input logic                       lease_seen,
    input logic                       restore_seen,
    input logic                       rejoin,
    input logic                       first_dropped_q,
    input logic                       issued,
    input logic                       enable_q,
    input logic                       master_q,
    input logic        [  POOL_W-1:0] borrowed,
    input logic        [  LENT_W-1:0] lent,
    input logic        [  LENT_W-1:0] claim,
    input logic signed [ELIMIT_W-1:0] limit,
    input logic                       take,
    input logic                       issue,
    input logic                       dropped,
    input logic                       stage1_valid,
    input logic                       stage1_visit,
    input token_t                     stage1_flit,
    input logic                       stage2_valid,
    input token_t                     stage2_flit,
    input logic                       out_valid_q,
    input logic        [  FLIT_W-1:0] out_flit,

    // Visit in its second cycle
    input logic              write,
    input logic [POOL_W-1:0] visit_borrowed,
    input logic [LENT_W-1:0] visit_lent,
    input logic [LENT_W-1:0] visit_claim,
    input logic [POOL_W-1:0] visit_free,
    input logic [POOL_W-1:0] visit_recall,
    input logic [POOL_W-1:0] borrowed_next,
    input logic [LENT_W-1:0] lent_next,
    input logic [LENT_W-1:0] claim_next,
    input logic [POOL_W-1:0] free_next,

    // Events inside the unit
    input logic               lend,
    input logic               borrow,
    input logic               recall,
    input logic               expiry,
    input logic [EPOCH_W-1:0] issue_epoch
);

  localparam int unsigned HIST = 3;

  function automatic logic is_token(input logic valid, input token_t data);
    return valid && data.kind == FLIT_TOKEN;
  endfunction

  // LIMITS
  logic signed [SUM_W-1:0] floor_excess;  // min(G, PWR_LIMIT) - PWR_LIMIT
  logic signed [SUM_W-1:0] excess;  // E - PWR_LIMIT
  logic signed [SUM_W-1:0] excess_next;
  logic                    holder;
  logic        [     31:0] lease_end;
  logic        [     31:0] restore_end;
  logic        [     31:0] regen_end;

  always_comb begin
    floor_excess = $signed(SUM_W'((floor < base) ? floor : base)) - $signed(SUM_W'(base));
    if (rejoin) excess = floor_excess;
    else excess = $signed(SUM_W'(borrowed)) - $signed(SUM_W'(lent));
    excess_next = $signed(SUM_W'(borrowed_next)) - $signed(SUM_W'(lent_next));
    holder      = borrowed != '0 || lent != '0;
    lease_end   = 32'(lease);
    restore_end = 32'(lease) + 32'(round);
    regen_end   = 32'(lease) + 2 * 32'(round);
  end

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

  assign kept    = rst_n && is_token(in_valid, in_data) && !dropped;
  assign foreign = rst_n && in_valid && !is_token(in_valid, in_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_before    <= '0;
      foreign_before <= '0;
      issued_before  <= '0;
      first_dropped  <= 1'b0;
    end else begin
      kept_before    <= {kept_before[HIST-2:0], kept};
      foreign_before <= {foreign_before[HIST-2:0], foreign};
      issued_before  <= {issued_before[HIST-2:0], issue};
      if (dropped && rejoin && !active_master) first_dropped <= 1'b1;
    end
    flit_before           <= {flit_before[HIST-2:0], in_data};
    issue_epoch_before    <= {issue_epoch_before[HIST-2:0], issue_epoch};
    was_running           <= started && rst_n;
    rejoin_before         <= rejoin;
    in_use_before         <= rejoin || enable || holder;
    written_before        <= write;
    borrowed_before       <= borrowed;
    lent_before           <= lent;
    idle_before           <= idle;
    issue_before          <= rst_n && issue;
    second_token_before   <= is_token(in_valid, in_data) && first_dropped && !active_master;
    limit_before          <= limit;
    started_before        <= started;

    state_before          <= '0;
    state_before.borrowed <= borrowed;
    state_before.lent     <= lent;
    state_before.limit    <= limit;
    state_before.rejoin   <= rejoin;
    state_before.drain    <= !enable && holder;

    events_before         <= '0;
    if (rst_n) begin
      events_before.token           <= is_token(in_valid, in_data);
      events_before.unknown         <= in_valid && !is_token(in_valid, in_data);
      events_before.dropped         <= dropped;
      events_before.lend            <= lend;
      events_before.borrow          <= borrow;
      events_before.recall          <= recall;
      events_before.expiry          <= expiry && borrowed != '0;
      events_before.issue           <= issue;
      events_before.expiry_borrowed <= borrowed;
      events_before.issue_epoch     <= issue_epoch;
    end
  end

  // CHANGES OF STATE
  logic restored;
  logic rejoined;

  assign restored = !written_before && lent_before != '0 && lent == '0;
  assign rejoined = rejoin_before && !rejoin;

  always_comb begin
    if (started && was_running) begin
      if (!written_before) begin
        assert (borrowed == borrowed_before || borrowed == '0);
        assert (lent == lent_before || lent == '0);
      end
      if (restored) assert (32'(idle_before) >= restore_end);
      if (borrowed_before != '0 && borrowed == '0 && !written_before)
        assert (32'(idle_before) >= lease_end);
      if (rejoin) assert (rejoin_before);
      if (rejoined) assert (32'(idle_before) >= regen_end || issue_before || second_token_before);
    end
    if (started && !was_running) assert (rejoin && !holder && claim == '0 && !issued);
  end

  // RING PORTS
  // A flit is registered only while rst_n is high.
  logic              port_valid_before;
  logic [FLIT_W-1:0] port_data_before;

  always_ff @(posedge clk) begin
    port_valid_before <= rst_n && ring_valid;
    port_data_before  <= ring_data;
  end

  always_comb begin
    if (started) begin
      assert (in_valid == port_valid_before);
      if (in_valid) assert (in_data == port_data_before);
    end
    if (rst_n) begin
      assert (out_valid == out_valid_q && out_data == out_flit);
    end
    if (started) assert (first_dropped_q == first_dropped);

    if (started && rst_n) begin
      if (kept_before[HIST-1])
        assert (is_token(
            out_valid, out_data
        ) && out_data[FLIT_W-FLIT_TYPE_W-1-:EPOCH_W] ==
            flit_before[HIST-1][FLIT_W-FLIT_TYPE_W-1-:EPOCH_W]);
      if (issued_before[HIST-1])
        assert (is_token(
            out_valid, out_data
        ) && out_data[FLIT_W-FLIT_TYPE_W-1-:EPOCH_W] == issue_epoch_before[HIST-1]);
      if (foreign_before[HIST-1]) assert (out_valid && out_data == flit_before[HIST-1]);
      if (!kept_before[HIST-1] && !issued_before[HIST-1] && !foreign_before[HIST-1])
        assert (!out_valid);
    end

    // The pipeline holds what the history gives even in a cycle with rst_n low
    if (started) begin
      for (int k = 0; k < HIST; k++)
      assert (32'(kept_before[k]) + 32'(foreign_before[k]) + 32'(issued_before[k]) <= 1);
      assert (stage1_valid == (kept_before[0] || foreign_before[0] || issued_before[0]));
      assert (stage2_valid == (kept_before[1] || foreign_before[1] || issued_before[1]));
      assert (out_valid_q == (kept_before[2] || foreign_before[2] || issued_before[2]));
      if (kept_before[0] || foreign_before[0]) assert (stage1_flit == flit_before[0]);
      if (kept_before[1] || foreign_before[1]) assert (stage2_flit == flit_before[1]);
      if (issued_before[0]) assert (stage1_flit.free == '0 && stage1_flit.recall == '0);
      if (issued_before[1]) assert (stage2_flit.free == '0 && stage2_flit.recall == '0);
      if (!(kept_before[0] || issued_before[0])) assert (!stage1_visit);
      if (!(kept_before[1] || issued_before[1])) assert (!write);
    end
  end

  // LOOP AND STATISTICS PORTS
  logic [MW_W-1:0] clipped;

  always_comb begin
    if (limit_before < 0) clipped = '0;
    else if (limit_before > $signed(ELIMIT_W'(2 ** MW_W - 1))) clipped = '1;
    else clipped = MW_W'(limit_before);

    if (started && rst_n && was_running) begin
      assert (limit_out == clipped);
      assert (in_use_out == in_use_before);
      assert (rejoin_out == rejoin_before);
    end
    // Events and state leave from registers, one cycle after the unit has them
    if (started && started_before) begin
      assert (state.borrowed == state_before.borrowed && state.lent == state_before.lent);
      assert (state.limit == state_before.limit && state.rejoin == state_before.rejoin);
      assert (state.drain == state_before.drain);
    end
    if (started && was_running) begin
      assert (events.token == events_before.token && events.unknown == events_before.unknown);
      assert (events.dropped == events_before.dropped && events.issue == events_before.issue);
      assert (events.lend == events_before.lend && events.borrow == events_before.borrow);
      assert (events.recall == events_before.recall && events.expiry == events_before.expiry);
      if (events.expiry) assert (events.expiry_borrowed == events_before.expiry_borrowed);
      if (events.issue) assert (events.issue_epoch == events_before.issue_epoch);
    end
    if (started && !was_running) assert (events == '0);
  end

endmodule
