// Checks of tq_pool that the pool proof also makes, ahead of its boundary registers.
module tq_formal_props_pool
  import tq_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    // Only the base and the pool fields are read, and some members of the records
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                     cfg,
    input logic                     flit_valid,   // registered ring input, decided on
    input logic        [FLIT_W-1:0] flit_data,
    input logic                     ring_valid_o,
    input logic        [FLIT_W-1:0] ring_data_o,
    input logic        [  MW_W-1:0] limit,
    input logic                     in_use,
    input logic                     rejoin,
    input pool_event_t              events,
    input pool_state_t              state
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned HIST = 3;
  localparam int unsigned SUM_W = ELIMIT_W + 2;
  localparam int unsigned AGE_W = 24;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Failures are counted for testbenches that run on past the first one
  int unsigned failures = 0;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_token(input logic valid, input token_t data);
    return valid && data.kind == FLIT_TOKEN;
  endfunction

  function automatic logic [POOL_W-1:0] free_of(input logic valid, input token_t data);
    return is_token(valid, data) ? data.free : '0;
  endfunction

  function automatic logic [EPOCH_W-1:0] epoch_of(input token_t data);
    return data.epoch;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // REGISTERS
  // The proof holds PWR_LIMIT and the pool registers, so the checks that need them held run only
  // while nothing has changed since the last reset of the unit.
  typedef struct packed {
    logic [MW_W-1:0]    pwr_limit;
    logic               pool_enable;
    logic               pool_master;
    logic [POOL_W-1:0]  pool_step;
    logic [MW_W-1:0]    pool_margin;
    logic [MW_W-1:0]    pool_floor;
    logic [POOL_W-1:0]  pool_max_borrow;
    logic [LEASE_W-1:0] pool_lease;
    logic [ROUND_W-1:0] pool_round;
  } pool_regs_t;

  logic       enable;
  logic       active_master;
  logic       enable_before;
  logic       master_before;
  logic       changed;
  logic       settled;
  pool_regs_t regs;
  pool_regs_t regs_before;

  assign enable = cfg.pool_enable;
  assign active_master = cfg.pool_enable && cfg.pool_master;
  assign regs = '{
          pwr_limit: cfg.pwr_limit,
          pool_enable: cfg.pool_enable,
          pool_master: cfg.pool_master,
          pool_step: cfg.pool_step,
          pool_margin: cfg.pool_margin,
          pool_floor: cfg.pool_floor,
          pool_max_borrow: cfg.pool_max_borrow,
          pool_lease: cfg.pool_lease,
          pool_round: cfg.pool_round
      };

  always_ff @(posedge clk) begin
    regs_before   <= regs;
    enable_before <= enable;
    master_before <= active_master;
    if (!rst_n) changed <= 1'b0;
    else if (regs != regs_before) changed <= 1'b1;
  end

  assign settled = !changed && regs == regs_before;

  // TOKENS INSIDE THE UNIT
  logic                         kept;
  logic                         take;
  logic                         holder;
  logic                         foreign;
  logic                         issued;
  logic [HIST-1:0]              kept_before;  // 1 to 3 cycles ago
  logic [HIST-1:0]              took_before;
  logic [HIST-1:0]              foreign_before;
  logic [HIST-1:0]              issued_before;
  logic [HIST-1:0][ FLIT_W-1:0] flit_before;
  logic [HIST-1:0][EPOCH_W-1:0] issue_epoch_before;

  assign kept    = is_token(flit_valid, flit_data) && !events.dropped;
  assign take    = kept && (enable || state.drain);
  assign foreign = flit_valid && !is_token(flit_valid, flit_data);
  assign issued  = events.issue;
  assign holder  = state.borrowed != '0 || state.lent != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_before    <= '0;
      took_before    <= '0;
      foreign_before <= '0;
      issued_before  <= '0;
    end else begin
      kept_before    <= {kept_before[HIST-2:0], kept};
      took_before    <= {took_before[HIST-2:0], take};
      foreign_before <= {foreign_before[HIST-2:0], foreign};
      issued_before  <= {issued_before[HIST-2:0], issued};
    end
    flit_before        <= {flit_before[HIST-2:0], flit_data};
    issue_epoch_before <= {issue_epoch_before[HIST-2:0], events.issue_epoch};
  end

  // IDLE COUNT
  // Q as the notes define it, counted from the ports
  logic             rejoin_drop;
  logic [AGE_W-1:0] idle;
  logic             dropped_first;

  assign rejoin_drop = events.dropped && state.rejoin && !active_master;

  always_ff @(posedge clk) begin
    if (!rst_n || take || issued || rejoin_drop || (active_master && !master_before) ||
        (enable && !enable_before))
      idle <= '0;
    else if (idle != AGE_MAX) idle <= idle + 1'b1;

    if (!rst_n) dropped_first <= 1'b0;
    else if (rejoin_drop) dropped_first <= 1'b1;
  end

  // HISTORY
  logic                       was_running;
  logic                       in_use_before;
  logic                       rejoin_before;
  logic        [  POOL_W-1:0] borrowed_before;
  logic        [  LENT_W-1:0] lent_before;
  logic        [  POOL_W-1:0] claim_before;
  logic signed [ELIMIT_W-1:0] limit_before;
  logic signed [   SUM_W-1:0] excess_before;
  logic        [   AGE_W-1:0] idle_before;
  logic                       second_token;
  logic                       issued_last;
  logic signed [   SUM_W-1:0] excess;  // E - PWR_LIMIT

  always_ff @(posedge clk) begin
    was_running     <= rst_n;
    in_use_before   <= state.rejoin || enable || state.drain;
    rejoin_before   <= state.rejoin;
    borrowed_before <= state.borrowed;
    lent_before     <= state.lent;
    claim_before    <= state.claim;
    limit_before    <= state.limit;
    excess_before   <= excess;
    idle_before     <= idle;
    second_token    <= is_token(flit_valid, flit_data) && dropped_first && !active_master;
    issued_last     <= issued;
  end

  logic signed [SUM_W-1:0] effective;
  logic signed [SUM_W-1:0] floor_limit;
  logic signed [SUM_W-1:0] rise;
  logic signed [SUM_W-1:0] available;
  logic        [ MW_W-1:0] clipped;
  logic                    written;
  logic                    restored;
  logic                    rejoined;

  always_comb begin
    effective = SUM_W'($signed(state.limit));
    floor_limit =
        $signed(SUM_W'((cfg.pool_floor < cfg.pwr_limit) ? cfg.pool_floor : cfg.pwr_limit));
    if (state.rejoin) excess = floor_limit - $signed(SUM_W'(cfg.pwr_limit));
    else excess = $signed(SUM_W'(state.borrowed)) - $signed(SUM_W'(state.lent));

    // Only leaving rejoin and the return of lent budget raise E with no token
    written  = took_before[HIST-1] || issued_before[HIST-1];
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
  end

  // RING AND ARRIVALS
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ring_valid_o)
  else begin
    failures++;
    $error("flit driven while in reset");
  end

  a_arrivals :
  assert property (@(posedge clk) disable iff (!rst_n) events.token == is_token(
      flit_valid, flit_data
  ) && events.unknown == foreign && (!events.dropped || events.token) &&
      (!events.issue || active_master))
  else begin
    failures++;
    $error("events token %0b unknown %0b dropped %0b issue %0b for flit %0b %h", events.token,
           events.unknown, events.dropped, events.issue, flit_valid, flit_data);
  end

  a_issue_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (settled && events.issue) |->
      (!flit_valid && 32'(idle) >= 32'(cfg.pool_lease) + 2 * 32'(cfg.pool_round)))
  else begin
    failures++;
    $error("token issued with a flit arriving or Q %0d below POOL_LEASE + 2 x POOL_ROUND", idle);
  end

  a_token_out :
  assert property (@(posedge clk) disable iff (!rst_n) kept_before[HIST-1] |-> (is_token(
      ring_valid_o, ring_data_o
  ) && epoch_of(
      ring_data_o
  ) == epoch_of(
      flit_before[HIST-1]
  )))
  else begin
    failures++;
    $error("token kept three cycles ago is not sent on with its epoch");
  end

  a_issue_out :
  assert property (@(posedge clk) disable iff (!rst_n) issued_before[HIST-1] |-> (is_token(
      ring_valid_o, ring_data_o
  ) && epoch_of(
      ring_data_o
  ) == issue_epoch_before[HIST-1]))
  else begin
    failures++;
    $error("token issued three cycles ago is not sent with its epoch");
  end

  a_foreign_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    foreign_before[HIST-1] |-> (ring_valid_o && ring_data_o == flit_before[HIST-1]))
  else begin
    failures++;
    $error("flit of another type not forwarded unchanged");
  end

  a_nothing_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!kept_before[HIST-1] && !issued_before[HIST-1] && !foreign_before[HIST-1]) |-> !ring_valid_o)
  else begin
    failures++;
    $error("flit sent with nothing kept, issued or forwarded three cycles ago");
  end

  // LOAN STATE
  a_loan_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(state.borrowed != '0 && state.lent != '0) && LENT_W'(state.claim) <= state.lent &&
    (!state.rejoin || !holder) && effective == $signed(
      SUM_W'(cfg.pwr_limit)
  ) + excess && state.drain == (!enable && holder))
  else begin
    failures++;
    $error("state B %0d Lt %0d C %0d E %0d rejoin %0b drain %0b is inconsistent", state.borrowed,
           state.lent, state.claim, state.limit, state.rejoin, state.drain);
  end

  a_loan_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled |-> (state.borrowed <= cfg.pool_max_borrow &&
                 (state.rejoin || effective >= $signed(
      SUM_W'(cfg.pool_floor)
  ))))
  else begin
    failures++;
    $error("B %0d above POOL_MAX_BORROW or E %0d below POOL_FLOOR", state.borrowed, state.limit);
  end

  a_loan_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled |-> ((state.borrowed == '0 || 32'(idle) <= 32'(cfg.pool_lease)) &&
                 (state.lent == '0 || 32'(idle) <= 32'(cfg.pool_lease) + 32'(cfg.pool_round))))
  else begin
    failures++;
    $error("B %0d or Lt %0d held %0d cycles after the last token", state.borrowed, state.lent,
           idle);
  end

  a_visit_out_of_rejoin :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled |-> ((took_before[0] || issued_before[0]) ? (!state.rejoin && idle == 0) :
                 (took_before[1] || issued_before[1]) ? (!state.rejoin && idle == 1) : 1'b1))
  else begin
    failures++;
    $error("visit in rejoin or with Q %0d", idle);
  end

  // CHANGES OF STATE
  a_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    !was_running |-> (state.rejoin && !holder && state.claim == '0))
  else begin
    failures++;
    $error("state after reset is not rejoin with nothing lent or borrowed");
  end

  a_between_visits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (was_running && !written) |->
      ((state.borrowed == borrowed_before || state.borrowed == '0) &&
       (state.lent == lent_before || state.lent == '0) &&
       (state.claim == claim_before || state.claim == '0)))
  else begin
    failures++;
    $error("B %0d Lt %0d C %0d changed with no visit", state.borrowed, state.lent, state.claim);
  end

  a_restore_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    (was_running && settled && restored) |->
      32'(idle_before) >= 32'(cfg.pool_lease) + 32'(cfg.pool_round))
  else begin
    failures++;
    $error("lent budget returned with Q %0d", idle_before);
  end

  a_rejoin_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state.rejoin && !rejoin_before) |-> !was_running)
  else begin
    failures++;
    $error("rejoin entered with no reset");
  end

  a_rejoin_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    (was_running && settled && rejoined) |->
      (32'(idle_before) >= 32'(cfg.pool_lease) + 2 * 32'(cfg.pool_round) || issued_last ||
       second_token))
  else begin
    failures++;
    $error("rejoin left with Q %0d, no issue and no second token", idle_before);
  end

  // LIMIT AND BALANCE
  a_limit_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    was_running |-> (limit == clipped && in_use == in_use_before && rejoin == rejoin_before))
  else begin
    failures++;
    $error("limit %0d in use %0b rejoin %0b do not follow the state of the cycle before", limit,
           in_use, rejoin);
  end

  // Written without disable iff, because reset can drop the token while E has taken its share
  a_balance :
  assert property (@(posedge clk) (was_running && settled) |-> (excess + $signed(
      SUM_W'(free_of(ring_valid_o, ring_data_o))
  ) <= available))
  else begin
    failures++;
    $error("E %0d and free budget out %0d exceed what E %0d and the token visited allow",
           state.limit, free_of(ring_valid_o, ring_data_o), limit_before);
  end

endmodule
