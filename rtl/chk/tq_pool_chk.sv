// Bound checks of tq_pool: ring latency, visit cases, loan state, limit, idle counter and rejoin.
module tq_pool_chk
  import tq_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    // The checker reads the pool fields and the base of the active set.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      ring_valid_i,
    input logic        [ FLIT_W-1:0] ring_data_i,
    input logic                      flit_valid,      // the registered input, decided on
    input logic        [ FLIT_W-1:0] flit_data,
    input logic                      ring_valid_o,
    input logic        [ FLIT_W-1:0] ring_data_o,
    input logic        [   MW_W-1:0] limit_out,
    input logic                      in_use,
    input logic                      rejoin_out,
    input pool_event_t               events,          // of the current cycle
    input pool_state_t               state,
    input pool_event_t               events_out,
    input pool_state_t               state_out,
    input logic        [ POOL_W-1:0] borrowed,
    input logic        [ POOL_W-1:0] visit_borrowed,  // loan the visit reads in its first cycle
    input logic        [ LENT_W-1:0] lent,
    input logic        [ LENT_W-1:0] claim,
    input logic        [EPOCH_W-1:0] epoch,
    input logic        [ IDLE_W-1:0] idle,
    input logic        [   MW_W-1:0] meas_mw,
    input logic                      meas_valid,
    input logic                      meas_bound,
    input logic                      rejoin,
    input logic                      first_dropped,
    input logic                      take,
    input logic                      rejoin_drop,
    input logic                      visit_start,     // first visit cycle
    input logic                      visit_write,     // second visit cycle
    input token_t                    visit_token,     // token in the second visit cycle
    input logic        [ POOL_W-1:0] borrowed_next,
    input logic        [ LENT_W-1:0] lent_next,
    input logic        [ LENT_W-1:0] claim_next,
    input logic        [   POOL_W:0] free_sum,
    input logic        [   POOL_W:0] recall_sum
);

  localparam int unsigned WIDE_W = 24;
  localparam logic [IDLE_W-1:0] IDLE_MAX = '1;
  localparam logic [MW_W-1:0] LIMIT_MAX = '1;

  // Failures are counted for testbenches that run on past the first one
  int unsigned failures = 0;

  // CYCLES SINCE RESET
  // Zero in the first cycle after reset, three from the fourth on.
  logic [1:0] live;

  always_ff @(posedge clk) begin
    if (!rst_n) live <= '0;
    else if (live != 2'd3) live <= live + 1'b1;
  end

  // CONFIGURATION HISTORY
  // The checker keeps its own copy of the enables, loaded through reset as the unit's are.
  logic enable;
  logic master;
  logic drain;
  logic enable_q;
  logic master_q;
  logic enable_rise;
  logic master_rise;

  assign enable      = cfg.pool_enable;
  assign master      = cfg.pool_enable && cfg.pool_master;
  assign drain       = !enable && (borrowed != '0 || lent != '0);
  assign enable_rise = enable && !enable_q;
  assign master_rise = master && !master_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
      master_q <= 1'b1;
    end else begin
      enable_q <= enable;
      master_q <= master;
    end
  end

  // THRESHOLDS
  logic [WIDE_W-1:0] lease;
  logic [WIDE_W-1:0] restore_at;
  logic [WIDE_W-1:0] regen_at;
  logic              past_lease;
  logic              past_restore;
  logic              past_regen;
  logic              is_token;
  logic              participating;

  assign lease         = WIDE_W'(cfg.pool_lease);
  assign restore_at    = lease + WIDE_W'(cfg.pool_round);
  assign regen_at      = restore_at + WIDE_W'(cfg.pool_round);
  assign past_lease    = WIDE_W'(idle) >= lease;
  assign past_restore  = WIDE_W'(idle) >= restore_at;
  assign past_regen    = WIDE_W'(idle) >= regen_at;
  assign is_token      = flit_valid && flit_data[FLIT_W-1-:FLIT_TYPE_W] == FLIT_TOKEN;
  assign participating = (enable || drain) && !rejoin;

  // REGISTER RANGES
  // The sanitizer keeps POOL_LEASE at least POOL_ROUND and POOL_ROUND at least 8, so Q is far
  // below POOL_LEASE while a visit holds the loan state, and an expiry never meets its write.
  a_register_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg.pool_round >= 16'd8 && WIDE_W'(cfg.pool_lease) >= WIDE_W'(cfg.pool_round))
  else begin
    failures++;
    $error("POOL_LEASE %0d or POOL_ROUND %0d outside the sanitized range", cfg.pool_lease,
           cfg.pool_round);
  end

  // RING
  logic passing;

  assign passing = (flit_valid && !events.dropped) || events.issue;

  a_ring_input :
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid == $past(
      rst_n && ring_valid_i
  ) && (!flit_valid || flit_data == $past(
      ring_data_i
  )))
  else begin
    failures++;
    $error("registered flit %0b %h is not the one that arrived in the cycle before", flit_valid,
           flit_data);
  end

  a_ring_reset :
  assert property (@(posedge clk) !rst_n |-> !ring_valid_o && ring_data_o == '0)
  else begin
    failures++;
    $error("flit driven in reset");
  end

  a_ring_early :
  assert property (@(posedge clk) disable iff (!rst_n) live != 2'd3 |-> !ring_valid_o)
  else begin
    failures++;
    $error("flit out in the first three cycles after reset");
  end

  a_ring_latency :
  assert property (@(posedge clk) disable iff (!rst_n) live == 2'd3 |-> ring_valid_o == $past(
      passing, 3
  ))
  else begin
    failures++;
    $error("flit out %0b, but three cycles earlier a flit passed %0b", ring_valid_o, $past(passing,
                                                                                           3));
  end

  a_ring_forward :
  assert property (@(posedge clk) disable iff (!rst_n) (live == 2'd3 && ring_valid_o && !$past(
      visit_start, 2
  )) |-> ring_data_o == $past(
      flit_data, 3
  ))
  else begin
    failures++;
    $error("forwarded flit %0h differs from the one that arrived, %0h", ring_data_o,
           $past(flit_data, 3));
  end

  a_ring_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) (live == 2'd3 && $past(
      visit_start, 2
  )) |-> (ring_valid_o && ring_data_o[FLIT_W-1-:FLIT_TYPE_W] == FLIT_TOKEN &&
          ring_data_o[FLIT_W-FLIT_TYPE_W-1-:EPOCH_W] == $past(
      epoch, 2
  )))
  else begin
    failures++;
    $error("visited token left without its type or the epoch of the visit");
  end

  // TOKEN DECISION
  a_drop_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.dropped |-> (is_token && !take && events.token))
  else begin
    failures++;
    $error("a drop without an arriving token, or a dropped token taken");
  end

  a_take_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> (is_token && (enable || drain) && !visit_start && !visit_write))
  else begin
    failures++;
    $error("token taken while visiting, disabled or without a token");
  end

  a_master_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    (is_token && master && flit_data[FLIT_W-FLIT_TYPE_W-1-:EPOCH_W] != epoch) |->
      events.dropped)
  else begin
    failures++;
    $error("active master kept a token of another epoch");
  end

  a_rejoin_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (is_token && !master && rejoin && !first_dropped) |-> (events.dropped && rejoin_drop))
  else begin
    failures++;
    $error("first token in rejoin not dropped");
  end

  a_disabled_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    (is_token && !enable && !drain && !rejoin && !visit_start && !visit_write) |->
      (!events.dropped && !take))
  else begin
    failures++;
    $error("disabled instance kept a token");
  end

  a_unknown :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.unknown == (flit_valid && !is_token) && events.token == is_token)
  else begin
    failures++;
    $error("token or unknown-flit count differs from the arriving flit");
  end

  // VISITS
  a_visit_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    (events.lend || events.borrow || events.recall) |->
      (visit_write && 32'(events.lend) + 32'(events.borrow) + 32'(events.recall) == 1))
  else begin
    failures++;
    $error("lend, borrow or recall counted outside a visit write, or two of them");
  end

  a_visit_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    visit_write |-> (visit_token.kind == FLIT_TOKEN && visit_token.epoch == epoch))
  else begin
    failures++;
    $error("visit of a flit that is not a token of the instance's epoch");
  end

  a_one_visit :
  assert property (@(posedge clk) disable iff (!rst_n) !(visit_start && visit_write))
  else begin
    failures++;
    $error("two visits in progress");
  end

  a_visit_order :
  assert property (@(posedge clk) disable iff (!rst_n) visit_start |=> visit_write)
  else begin
    failures++;
    $error("visit without its second cycle");
  end

  a_token_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    visit_write |-> (!free_sum[POOL_W] && !recall_sum[POOL_W]))
  else begin
    failures++;
    $error("visit took the token's F to %0d or R to %0d", free_sum, recall_sum);
  end

  // A move never creates budget: what the token gains the instance gives up.
  a_visit_conserves :
  assert property (@(posedge clk) disable iff (!rst_n)
    visit_write |-> (WIDE_W'(free_sum) + WIDE_W'(borrowed_next) - WIDE_W'(lent_next) ==
      WIDE_W'(visit_token.free) + WIDE_W'(borrowed) - WIDE_W'(lent)))
  else begin
    failures++;
    $error("visit changed F + B - Lt from %0d + %0d - %0d to %0d + %0d - %0d", visit_token.free,
           borrowed, lent, free_sum, borrowed_next, lent_next);
  end

  // Paying and taking shrink R by no more than the claim they settle.
  a_visit_recall :
  assert property (@(posedge clk) disable iff (!rst_n) visit_write |-> ($signed(
      WIDE_W'(recall_sum)
  ) - $signed(
      WIDE_W'(claim_next)
  ) >= $signed(
      WIDE_W'(visit_token.recall)
  ) - $signed(
      WIDE_W'(claim)
  )))
  else begin
    failures++;
    $error("visit took R - C from %0d - %0d to %0d - %0d", visit_token.recall, claim, recall_sum,
           claim_next);
  end

  // CASES OF A VISIT
  // The visit reads the registers and the measurement in its first cycle, and B, Lt and C hold
  // until its write, so the checks below compare the write with the state and token it started from.
  // A master rise in the first cycle drops the loan the visit would read, so the cases are decided
  // on the loan the visit reads.
  logic signed [WIDE_W-1:0] limit_now;  // E outside rejoin
  logic signed [WIDE_W-1:0] want_level;  // M + POOL_MARGIN
  logic signed [WIDE_W-1:0] surplus_level;  // M + 2 x POOL_MARGIN
  logic                     visit_enable;
  logic                     visit_wants;
  logic                     visit_surplus;
  logic                     visit_short;
  logic signed [WIDE_W-1:0] visit_surplus_mw;  // S
  logic signed [WIDE_W-1:0] visit_above_floor;  // E - G
  logic        [WIDE_W-1:0] visit_step;
  logic        [WIDE_W-1:0] high;  // H = 8191 - D
  logic        [WIDE_W-1:0] free_in;
  logic        [WIDE_W-1:0] recall_in;
  logic        [WIDE_W-1:0] recall_kept;  // R - min(C, R)
  logic        [WIDE_W-1:0] keep_level;  // max(H, R - min(C, R))
  logic        [WIDE_W-1:0] take_back;  // min(D, Lt, F - keep_level)
  logic        [WIDE_W-1:0] return_top;  // U = min(8191, max(H, F + B))
  logic signed [WIDE_W-1:0] return_cap;  // min(D, S, E - G, U - F)
  logic        [WIDE_W-1:0] returned;  // x when positive, else 0
  logic        [WIDE_W-1:0] returned_loan;  // min(x, B)

  assign limit_now     = $signed(WIDE_W'(cfg.pwr_limit) + WIDE_W'(visit_borrowed) - WIDE_W'(lent));
  assign want_level    = $signed(WIDE_W'(meas_mw) + WIDE_W'(cfg.pool_margin));
  assign surplus_level = $signed(WIDE_W'(meas_mw) + (WIDE_W'(cfg.pool_margin) << 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visit_enable      <= 1'b0;
      visit_wants       <= 1'b0;
      visit_surplus     <= 1'b0;
      visit_short       <= 1'b0;
      visit_surplus_mw  <= '0;
      visit_above_floor <= '0;
      visit_step        <= '0;
    end else if (visit_start) begin
      visit_enable      <= cfg.pool_enable;
      visit_wants       <= meas_valid && meas_bound && want_level >= limit_now;
      visit_surplus     <= meas_valid && surplus_level < limit_now;
      visit_short       <= limit_now < $signed(WIDE_W'(cfg.pool_floor));
      visit_surplus_mw  <= limit_now - surplus_level;
      visit_above_floor <= limit_now - $signed(WIDE_W'(cfg.pool_floor));
      visit_step        <= WIDE_W'(cfg.pool_step);
    end
  end

  always_comb begin
    high        = WIDE_W'(POOL_MAX) - visit_step;
    free_in     = WIDE_W'(visit_token.free);
    recall_in   = WIDE_W'(visit_token.recall);
    recall_kept = (WIDE_W'(claim) < recall_in) ? recall_in - WIDE_W'(claim) : '0;
    keep_level  = (high > recall_kept) ? high : recall_kept;
    take_back   = (free_in > keep_level) ? free_in - keep_level : '0;
    if (take_back > visit_step) take_back = visit_step;
    if (take_back > WIDE_W'(lent)) take_back = WIDE_W'(lent);

    return_top = free_in + WIDE_W'(borrowed);
    if (return_top < high) return_top = high;
    if (return_top > WIDE_W'(POOL_MAX)) return_top = WIDE_W'(POOL_MAX);
    return_cap = $signed(return_top - free_in);
    if ($signed(visit_step) < return_cap) return_cap = $signed(visit_step);
    if (visit_surplus_mw < return_cap) return_cap = visit_surplus_mw;
    if (visit_above_floor < return_cap) return_cap = visit_above_floor;
    returned      = (return_cap > 0) ? $unsigned(return_cap) : '0;
    returned_loan = (returned < WIDE_W'(borrowed)) ? returned : WIDE_W'(borrowed);
  end

  // Between a want and a surplus an instance without lent budget moves nothing, unless it pays a
  // recall.
  a_dead_band :
  assert property (@(posedge clk) disable iff (!rst_n)
    (visit_write && visit_enable && lent == '0 && !visit_wants && !visit_surplus &&
      !(borrowed != '0 && recall_in > free_in)) |->
      (borrowed_next == borrowed && lent_next == '0 && claim_next == claim &&
        WIDE_W'(free_sum) == free_in && WIDE_W'(recall_sum) == recall_in))
  else begin
    failures++;
    $error("visit in the dead band moved B %0d to %0d or F %0d to %0d", borrowed, borrowed_next,
           free_in, free_sum);
  end

  // Keep drops the claim and takes back exactly what lies above both H and the remaining recall.
  a_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    (visit_write && visit_enable && lent != '0 && !visit_wants && !visit_short) |->
      (claim_next == '0 && WIDE_W'(recall_sum) == recall_kept && borrowed_next == '0 &&
        ((take_back != '0) ? (WIDE_W'(lent_next) == WIDE_W'(lent) - take_back &&
          !events.lend) : (lent_next >= lent && WIDE_W'(free_sum) <= (
          (free_in > high) ? free_in : high)))))
  else begin
    failures++;
    $error("Keep took Lt %0d to %0d and F %0d to %0d, R %0d to %0d", lent, lent_next, free_in,
           free_sum, recall_in, recall_sum);
  end

  // Return and lend moves exactly x, of which B goes first.
  a_return_lend :
  assert property (@(posedge clk) disable iff (!rst_n)
    (visit_write && visit_enable && lent == '0 && visit_surplus &&
      !(borrowed != '0 && recall_in > free_in)) |->
      (WIDE_W'(free_sum) == free_in + returned &&
        WIDE_W'(borrowed_next) == WIDE_W'(borrowed) - returned_loan &&
        WIDE_W'(lent_next) == returned - returned_loan && WIDE_W'(recall_sum) == recall_in &&
        claim_next == '0 && events.lend == (returned != '0)))
  else begin
    failures++;
    $error("Return and lend moved F %0d to %0d and B %0d to %0d, Lt to %0d, expected x = %0d",
           free_in, free_sum, borrowed, borrowed_next, lent_next, returned);
  end

  // Every lend of the instance's own budget, with or without a loan, fills the token up to H only.
  a_lend_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (visit_write && lent_next > lent) |-> (events.lend && WIDE_W'(free_sum) <= high))
  else begin
    failures++;
    $error("lend of %0d own budget filled the token to %0d, above %0d", lent_next - lent, free_sum,
           high);
  end

  // LOAN STATE
  a_borrow_or_lend :
  assert property (@(posedge clk) disable iff (!rst_n) !(borrowed != '0 && lent != '0))
  else begin
    failures++;
    $error("borrowed %0d and lent %0d together", borrowed, lent);
  end

  a_claim_lent :
  assert property (@(posedge clk) disable iff (!rst_n) claim <= lent)
  else begin
    failures++;
    $error("claim %0d above the lent budget %0d", claim, lent);
  end

  // POOL_MAX_BORROW bounds every borrow. A lower value written later leaves B above it until
  // B is handed back, so the bound is checked when B rises, against the value the visit read.
  a_borrow_limit :
  assert property (@(posedge clk) disable iff (!rst_n) (live == 2'd3 && borrowed > $past(
      borrowed
  )) |-> borrowed <= $past(
      cfg.pool_max_borrow, 2
  ))
  else begin
    failures++;
    $error("borrowed budget rose to %0d, above POOL_MAX_BORROW %0d", borrowed,
           $past(cfg.pool_max_borrow, 2));
  end

  a_state_change :
  assert property (@(posedge clk) disable iff (!rst_n) (live != '0 && (borrowed != $past(
      borrowed
  ) || lent != $past(
      lent
  ) || claim != $past(
      claim
  ))) |-> ($past(
      visit_write
  ) || ($past(
      events.expiry || master_rise
  ) && borrowed == '0) || ($past(
      participating && past_restore
  ) && lent == '0 && claim == '0)))
  else begin
    failures++;
    $error("loan state changed outside a visit, an expiry, a restore or a new master");
  end

  a_rejoin_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    rejoin |-> (borrowed == '0 && lent == '0 && claim == '0))
  else begin
    failures++;
    $error("loan state held in rejoin");
  end

  // EFFECTIVE LIMIT
  logic signed [WIDE_W-1:0] expected_limit;
  logic        [  MW_W-1:0] clipped;

  always_comb begin
    if (rejoin) begin
      expected_limit = (cfg.pool_floor < cfg.pwr_limit) ? WIDE_W'(cfg.pool_floor) :
                       WIDE_W'(cfg.pwr_limit);
    end else begin
      expected_limit = WIDE_W'(cfg.pwr_limit) + WIDE_W'(borrowed) - WIDE_W'(lent);
    end
    if (expected_limit < 0) clipped = '0;
    else if (expected_limit > WIDE_W'(LIMIT_MAX)) clipped = LIMIT_MAX;
    else clipped = expected_limit[MW_W-1:0];
  end

  a_limit_state :
  assert property (@(posedge clk) disable iff (!rst_n) WIDE_W'(state.limit) == expected_limit)
  else begin
    failures++;
    $error("effective limit %0d, expected %0d", state.limit, expected_limit);
  end

  a_limit_out :
  assert property (@(posedge clk) disable iff (!rst_n) live != '0 |-> (limit_out == $past(
      clipped
  ) && rejoin_out == $past(
      rejoin
  ) && in_use == $past(
      rejoin || enable || drain
  )))
  else begin
    failures++;
    $error("loop limit %0d is not the clipped limit %0d of the cycle before", limit_out,
           $past(clipped));
  end

  a_state_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state.borrowed == borrowed && state.lent == lent && state.epoch == epoch &&
      state.rejoin == rejoin && state.drain == drain &&
      LENT_W'(state.claim) == ((claim > LENT_W'(POOL_MAX)) ? LENT_W'(POOL_MAX) : claim)))
  else begin
    failures++;
    $error("state record differs from the loan state");
  end

  // BOUNDARY REGISTERS
  a_events_out :
  assert property (@(posedge clk) disable iff (!rst_n) events_out == ((live == '0) ? '0 : $past(
      events
  )))
  else begin
    failures++;
    $error("event record out %0h, not the events of the cycle before", events_out);
  end

  a_state_out :
  assert property (@(posedge clk) disable iff (!rst_n) live != '0 |-> state_out == $past(state))
  else begin
    failures++;
    $error("state record out %0h, not the state of the cycle before", state_out);
  end

  // IDLE COUNTER
  logic idle_clear;
  logic lease_seen_q;
  logic restore_seen_q;

  assign idle_clear = take || events.issue || rejoin_drop || master_rise ||
                      (enable_rise && borrowed == '0 && lent == '0);

  a_master_drops_loan :
  assert property (@(posedge clk) disable iff (!rst_n) master_rise |=> borrowed == '0)
  else begin
    failures++;
    $error("a new master kept its borrowed budget");
  end

  always_ff @(posedge clk) begin
    if (!rst_n || idle_clear) begin
      lease_seen_q   <= 1'b0;
      restore_seen_q <= 1'b0;
    end else begin
      lease_seen_q   <= lease_seen_q || past_lease;
      restore_seen_q <= restore_seen_q || past_restore;
    end
  end

  a_idle_reset :
  assert property (@(posedge clk) disable iff (!rst_n) live == '0 |-> idle == '0)
  else begin
    failures++;
    $error("idle counter %0d in the first cycle after reset", idle);
  end

  a_idle_count :
  assert property (@(posedge clk) disable iff (!rst_n) live != '0 |-> idle == ($past(
      idle_clear
  ) ? '0 : ($past(
      idle
  ) == IDLE_MAX ? IDLE_MAX : $past(
      idle
  ) + 1'b1)))
  else begin
    failures++;
    $error("idle counter %0d after %0d, clear %0b", idle, $past(idle), $past(idle_clear));
  end

  a_expiry :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.expiry == (participating && past_lease && !lease_seen_q && borrowed != '0))
  else begin
    failures++;
    $error("lease expiry %0b at idle count %0d", events.expiry, idle);
  end

  a_expiry_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.expiry |-> events.expiry_borrowed == borrowed)
  else begin
    failures++;
    $error("lease expiry reports %0d, not the borrowed %0d", events.expiry_borrowed, borrowed);
  end

  a_expiry_drop :
  assert property (@(posedge clk) disable iff (!rst_n) events.expiry |=> borrowed == '0)
  else begin
    failures++;
    $error("borrowed budget kept after a lease expiry");
  end

  a_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
    (participating && past_restore && !restore_seen_q) |=> (lent == '0 && claim == '0))
  else begin
    failures++;
    $error("lent budget kept past POOL_LEASE + POOL_ROUND");
  end

  a_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.issue == (master && !master_rise && past_regen && !flit_valid))
  else begin
    failures++;
    $error("token issue %0b at idle count %0d", events.issue, idle);
  end

  a_issue_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.issue |-> (events.issue_epoch == epoch + 1'b1 && !visit_start && !visit_write))
  else begin
    failures++;
    $error("issue with epoch %0d after %0d, or during a visit", events.issue_epoch, epoch);
  end

  a_issue_visit :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.issue |=> (visit_start && epoch == $past(
      epoch
  ) + 1'b1))
  else begin
    failures++;
    $error("issued token not visited, or the epoch not advanced");
  end

  // REJOIN
  a_rejoin_exit :
  assert property (@(posedge clk) disable iff (!rst_n) (live != '0 && !rejoin && $past(
      rejoin
  )) |-> $past(
      events.issue || past_regen || (is_token && !master && first_dropped)
  ))
  else begin
    failures++;
    $error("rejoin left without the second token, the idle time or an issue");
  end

  a_rejoin_timer :
  assert property (@(posedge clk) disable iff (!rst_n) (rejoin && past_regen) |=> !rejoin)
  else begin
    failures++;
    $error("rejoin kept past POOL_LEASE + 2 x POOL_ROUND idle cycles");
  end

endmodule
