// Formal harness of a ring of three tq_pool units with free hop delays, lost flits and resets.
module tq_formal_pool
  import tq_pkg::*;
#(
    parameter int unsigned NUM_UNITS  = 3,
    parameter bit          FREE_UNITS = 1'b1
) (
    input logic clk,

    // Free resets of each unit alone, and commits that bring the same values
    input logic [NUM_UNITS-1:0] rst_n,
    input logic [NUM_UNITS-1:0] commit,

    // Free loop measurements
    input logic [NUM_UNITS-1:0][MW_W-1:0] meas_mw,
    input logic [NUM_UNITS-1:0]           meas_valid,
    input logic [NUM_UNITS-1:0]           bound,

    // Free hops, hop h carrying the output of unit h
    input logic [NUM_UNITS-1:0]             hop_short,   // first stage leaves after one cycle
    input logic [NUM_UNITS-1:0]             hop_drop,
    input logic [NUM_UNITS-1:0]             hop_insert,  // a flit of another type on an idle hop
    input logic [NUM_UNITS-1:0][FLIT_W-1:0] hop_foreign,

    // Free units: their outputs, constrained only by the checks of the unit
    input logic        [NUM_UNITS-1:0]             free_valid,
    input logic        [NUM_UNITS-1:0][FLIT_W-1:0] free_data,
    input pool_state_t [NUM_UNITS-1:0]             free_state,
    input pool_event_t [NUM_UNITS-1:0]             free_events,
    input logic        [NUM_UNITS-1:0][  MW_W-1:0] free_limit,
    input logic        [NUM_UNITS-1:0]             free_in_use,
    input logic        [NUM_UNITS-1:0]             free_rejoin
);

  localparam int unsigned HOP_MAX = 2;
  localparam int unsigned UNIT_TRIP = 3 + HOP_MAX;  // arrival to arrival at the next unit
  localparam int unsigned TRIP = NUM_UNITS * UNIT_TRIP;  // longest round trip
  localparam int unsigned UNIT_W = $clog2(NUM_UNITS);
  localparam int unsigned SUM_W = ELIMIT_W + 2;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned HIST = 3;  // cycles a flit spends in a unit
  localparam int unsigned AGE_W = 8;
  localparam int unsigned ARRIVE_W = $clog2(TRIP + 1);

  // INITIAL RESET
  // Every unit starts in reset and every hop stage starts empty. Later resets are free.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst_n == '0);
  end

  // CONFIGURATION
  // Lease and round are common to the ring, and the round bounds a trip through three units and
  // three hops of HOP_MAX stages.
  logic [NUM_UNITS-1:0][  MW_W-1:0] base;
  logic [NUM_UNITS-1:0][  MW_W-1:0] floor;
  logic [NUM_UNITS-1:0][  MW_W-1:0] margin;
  logic [NUM_UNITS-1:0][POOL_W-1:0] step;
  logic [NUM_UNITS-1:0][POOL_W-1:0] max_borrow;
  logic [NUM_UNITS-1:0]             enable;
  logic [   UNIT_W-1:0]             master;
  logic [NUM_UNITS-1:0]             active_master;
  logic [  LEASE_W-1:0]             lease;
  logic [  ROUND_W-1:0]             round;

  tq_formal_pool_cfg #(
      .NUM_UNITS(NUM_UNITS),
      .TRIP     (TRIP)
  ) u_cfg (
      .clk       (clk),
      .base      (base),
      .floor     (floor),
      .margin    (margin),
      .step      (step),
      .max_borrow(max_borrow),
      .enable    (enable),
      .master    (master),
      .lease     (lease),
      .round     (round)
  );

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) active_master[u] = enable[u] && master == UNIT_W'(u);
  end

  // UNITS
  logic        [NUM_UNITS-1:0]                         out_valid;
  logic        [NUM_UNITS-1:0][FLIT_W-1:0]             in_data;
  logic        [NUM_UNITS-1:0][FLIT_W-1:0]             out_data;
  logic        [NUM_UNITS-1:0]                         in_valid;
  pool_state_t [NUM_UNITS-1:0]                         state;
  logic        [NUM_UNITS-1:0]                         events_dropped;
  logic        [NUM_UNITS-1:0]                         kept;
  logic        [NUM_UNITS-1:0]                         issued;
  logic        [NUM_UNITS-1:0][  HIST-1:0]             kept_before;
  logic        [NUM_UNITS-1:0][  HIST-1:0]             issued_before;
  logic        [NUM_UNITS-1:0][  HIST-1:0][FLIT_W-1:0] flit_before;
  logic signed [    SUM_W-1:0]                         excess         [NUM_UNITS];
  logic        [NUM_UNITS-1:0][ AGE_W-1:0]             idle;
  logic        [NUM_UNITS-1:0]                         dropped_first;

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    tq_cfg_if cfg_if ();
    tq_pool_if pool_if ();

    always_comb begin
      cfg_if.cfg                 = tq_csr_pkg::CFG_RESET;
      cfg_if.cfg.pwr_limit       = base[u];
      cfg_if.cfg.pool_enable     = enable[u];
      cfg_if.cfg.pool_master     = master == UNIT_W'(u);
      cfg_if.cfg.pool_step       = step[u];
      cfg_if.cfg.pool_margin     = margin[u];
      cfg_if.cfg.pool_floor      = floor[u];
      cfg_if.cfg.pool_max_borrow = max_borrow[u];
      cfg_if.cfg.pool_lease      = lease;
      cfg_if.cfg.pool_round      = round;
      cfg_if.commit              = commit[u];
      cfg_if.bucket_end          = 1'b0;
      cfg_if.window_end          = 1'b0;
      cfg_if.period_end          = 1'b0;
      cfg_if.bucket              = '0;

      pool_if.meas_mw            = meas_mw[u];
      pool_if.meas_valid         = meas_valid[u];
      pool_if.bound              = bound[u];
    end

    // Unit state that the lemmas of the checks name
    logic [IDLE_W-1:0]             unit_idle;
    logic                          unit_lease_seen;
    logic                          unit_restore_seen;
    logic                          unit_first_dropped;
    logic                          unit_enable;
    logic                          unit_master;
    logic                          unit_issued;
    logic [LENT_W-1:0]             unit_claim;
    logic [       2:0]             unit_valid;
    logic [       1:0]             unit_visit;
    logic [       1:0][FLIT_W-1:0] unit_flit;

    // With free units the checks of the unit, proven of tq_pool alone, are the only constraints,
    // so the ring is proven for every unit that passes them
    if (FREE_UNITS) begin : g_free
      assign out_valid[u] = free_valid[u];
      assign out_data[u] = free_data[u];
      assign pool_if.state = free_state[u];
      assign pool_if.events = free_events[u];
      assign pool_if.limit = free_limit[u];
      assign pool_if.in_use = free_in_use[u];
      assign pool_if.rejoin = free_rejoin[u];
      assign {unit_idle, unit_lease_seen, unit_restore_seen, unit_first_dropped, unit_enable,
              unit_master, unit_issued, unit_claim, unit_valid, unit_visit, unit_flit} = '0;
    end else begin : g_rtl
      tq_pool u_pool (
          .clk         (clk),
          .rst_n       (rst_n[u]),
          .cfg_if      (cfg_if),
          .pool_if     (pool_if),
          .ring_valid_i(in_valid[u]),
          .ring_data_i (in_data[u]),
          .ring_valid_o(out_valid[u]),
          .ring_data_o (out_data[u])
      );

      assign unit_idle = u_pool.idle_q;
      assign unit_lease_seen = u_pool.lease_seen_q;
      assign unit_restore_seen = u_pool.restore_seen_q;
      assign unit_first_dropped = u_pool.first_dropped_q;
      assign unit_enable = u_pool.enable_q;
      assign unit_master = u_pool.master_q;
      assign unit_issued = u_pool.issued_q;
      assign unit_claim = u_pool.claim_q;
      assign unit_valid = {u_pool.out_valid_q, u_pool.stage2_valid_q, u_pool.stage1_valid_q};
      assign unit_visit = {u_pool.visit_write, u_pool.stage1_visit_q};
      assign unit_flit = {u_pool.stage2_flit_q, u_pool.stage1_flit_q};
    end

    tq_formal_pool_unit #(
        .SUM_W (SUM_W),
        .AGE_W (AGE_W),
        .LEMMAS(!FREE_UNITS)
    ) u_check (
        .clk               (clk),
        .started           (started),
        .rst_n             (rst_n[u]),
        .base              (base[u]),
        .floor             (floor[u]),
        .max_borrow        (max_borrow[u]),
        .enable            (enable[u]),
        .active_master     (active_master[u]),
        .lease             (lease),
        .round             (round),
        .in_valid          (in_valid[u]),
        .in_data           (in_data[u]),
        .out_valid         (out_valid[u]),
        .out_data          (out_data[u]),
        .pool_if           (pool_if),
        .unit_idle         (unit_idle),
        .unit_lease_seen   (unit_lease_seen),
        .unit_restore_seen (unit_restore_seen),
        .unit_first_dropped(unit_first_dropped),
        .unit_enable       (unit_enable),
        .unit_master       (unit_master),
        .unit_issued       (unit_issued),
        .unit_claim        (unit_claim),
        .unit_valid        (unit_valid),
        .unit_visit        (unit_visit),
        .unit_flit         (unit_flit),
        .kept              (kept[u]),
        .issued            (issued[u]),
        .kept_before       (kept_before[u]),
        .issued_before     (issued_before[u]),
        .flit_before       (flit_before[u]),
        .excess            (excess[u]),
        .idle              (idle[u]),
        .dropped_first     (dropped_first[u])
    );

    assign state[u]          = pool_if.state;
    assign events_dropped[u] = pool_if.events.dropped;
  end

  // HOPS
  // Each hop has two stages after the unit's output flop. A flit leaves the first stage when the
  // hop chooses so and the second stage is empty, else it moves on and leaves from the second, so
  // flits keep their order, one leaves per cycle, and each takes one or two cycles. Any flit that
  // leaves may be lost, and a flit of another type may take an idle slot.
  logic [NUM_UNITS-1:0]             first_valid = '0;
  logic [NUM_UNITS-1:0]             second_valid = '0;
  logic [NUM_UNITS-1:0][FLIT_W-1:0] first_data;
  logic [NUM_UNITS-1:0][FLIT_W-1:0] second_data;
  logic [NUM_UNITS-1:0]             leave_first;
  logic [NUM_UNITS-1:0]             leave_valid;
  logic [NUM_UNITS-1:0][FLIT_W-1:0] leave_data;

  always_comb begin
    for (int h = 0; h < NUM_UNITS; h++) begin
      leave_first[h] = !second_valid[h] && first_valid[h] && hop_short[h];
      if (second_valid[h]) begin
        leave_valid[h] = 1'b1;
        leave_data[h]  = second_data[h];
      end else if (leave_first[h]) begin
        leave_valid[h] = 1'b1;
        leave_data[h]  = first_data[h];
      end else begin
        leave_valid[h] = hop_insert[h];
        leave_data[h]  = hop_foreign[h];
      end
      if (hop_insert[h]) assume (!is_token(1'b1, hop_foreign[h]));
    end

    for (int u = 0; u < NUM_UNITS; u++) begin
      int unsigned h;
      h           = (u + NUM_UNITS - 1) % NUM_UNITS;
      in_valid[u] = leave_valid[h] && !hop_drop[h];
      in_data[u]  = leave_data[h];
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < NUM_UNITS; h++) begin
      first_valid[h]  <= out_valid[h];
      first_data[h]   <= out_data[h];
      second_valid[h] <= first_valid[h] && !leave_first[h];
      second_data[h]  <= first_data[h];
    end
  end

  // CONSERVATION SUM
  // Taken as the sum of E - PWR_LIMIT over the units plus the free budget in flight, against 0.
  // The unit checks tie each E - PWR_LIMIT to state.limit. A token is counted once: in a unit
  // from its arrival until it leaves, or in its arrival cycle alone if the unit drops it, and on
  // the hop after it from the unit's output flop until it arrives, or until the cycle it is lost.
  // With at most one token, which is checked as well, the budget a unit carries is the OR of the
  // amounts at its places. Each unit's term is E - PWR_LIMIT plus what it carries, so a visit
  // changes one term only, which spares the solver a long sum.
  function automatic logic is_token(input logic valid, input token_t data);
    return valid && data.kind == FLIT_TOKEN;
  endfunction

  function automatic logic [POOL_W-1:0] free_of(input logic valid, input token_t data);
    return is_token(valid, data) ? data.free : '0;
  endfunction

  logic        [NUM_UNITS-1:0]             first_counted;
  logic        [NUM_UNITS-1:0]             second_counted;
  logic        [NUM_UNITS-1:0][POOL_W-1:0] carried;
  logic signed [    SUM_W-1:0]             total;
  logic        [  COUNT_W-1:0]             tokens;

  always_comb begin
    tokens = '0;
    total  = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      first_counted[u]  = !(leave_first[u] && !hop_drop[u]);
      second_counted[u] = hop_drop[u];
      carried[u]        = '0;

      // in unit u
      if (rst_n[u]) begin
        carried[u] |= free_of(in_valid[u], in_data[u]);
        tokens += COUNT_W'(is_token(in_valid[u], in_data[u])) + COUNT_W'(issued[u]);
        for (int k = 0; k < HIST - 1; k++) begin
          carried[u] |= free_of(kept_before[u][k], flit_before[u][k]);
          tokens += COUNT_W'(kept_before[u][k]) + COUNT_W'(issued_before[u][k]);
        end
      end

      // on the hop after it
      carried[u] |= free_of(out_valid[u], out_data[u]);
      carried[u] |= free_of(first_valid[u] && first_counted[u], first_data[u]);
      carried[u] |= free_of(second_valid[u] && second_counted[u], second_data[u]);
      tokens += COUNT_W'(is_token(out_valid[u], out_data[u]));
      tokens += COUNT_W'(is_token(first_valid[u] && first_counted[u], first_data[u]));
      tokens += COUNT_W'(is_token(second_valid[u] && second_counted[u], second_data[u]));

      total += excess[u] + $signed(SUM_W'(carried[u]));
    end
  end

  // Flops hold free values in the first cycle, before the initial reset has acted
  always_comb begin
    if (started) begin
      assert (total <= 0);
      assert (tokens <= 1);
    end else begin
      assert (first_valid == '0 && second_valid == '0);
    end
  end

  // INDUCTION LEMMAS
  // The sum alone is not inductive, because lent budget returns and rejoin ends on idle counts
  // that depend on where the token was. The lemmas say that every unit that took the token since
  // its issue (current) sees it again within a trip while it lives, that E - PWR_LIMIT of the
  // current units plus its free budget is at most 0 while every other unit has nothing out, and
  // that after a loss every borrower took the token at most a round after the master and after
  // each current lender or rejoining unit.
  logic [NUM_UNITS-1:0] take;
  logic                 issue;
  logic [NUM_UNITS-1:0] current = '0;

  always_comb begin
    issue = 1'b0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      take[u] = kept[u] && enable[u];
      issue   = issue || issued[u];
    end
  end

  // Kept through a reset, because the budget the unit had out is still on the ring
  always_ff @(posedge clk) begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (issue) current[u] <= issued[u];
      else if (take[u]) current[u] <= 1'b1;
    end
  end

  // Where the token is, as the cycles until it next arrives at each unit at most. A token that
  // arrives counts even if it is dropped. The token just issued is left out, since the units
  // still hold the state of the token before.
  logic                               live;
  logic [NUM_UNITS-1:0][ARRIVE_W-1:0] arrive;

  function automatic int unsigned ahead(input int unsigned from, input int unsigned to);
    return (to + 2 * NUM_UNITS - from - 1) % NUM_UNITS;  // units between them
  endfunction

  always_comb begin
    live   = 1'b0;
    arrive = '0;
    for (int w = 0; w < NUM_UNITS; w++) begin
      logic [HIST-1:0] held;
      held = {
        kept_before[w][1] || issued_before[w][1],
        kept_before[w][0] || issued_before[w][0],
        is_token(in_valid[w], in_data[w])
      };
      for (int k = 0; k < HIST; k++) begin
        if (rst_n[w] && held[k]) begin
          live = 1'b1;
          for (int u = 0; u < NUM_UNITS; u++) begin
            if (k != 0 || u != w) arrive[u] |= ARRIVE_W'(UNIT_TRIP - k + UNIT_TRIP * ahead(w, u));
          end
        end
      end
      if (is_token(out_valid[w], out_data[w])) begin
        live = 1'b1;
        for (int u = 0; u < NUM_UNITS; u++)
        arrive[u] |= ARRIVE_W'(HOP_MAX + UNIT_TRIP * ahead(w, u));
      end
      if (is_token(first_valid[w] && first_counted[w], first_data[w])) begin
        live = 1'b1;
        for (int u = 0; u < NUM_UNITS; u++)
        arrive[u] |= ARRIVE_W'((leave_first[w] ? 0 : 1) + UNIT_TRIP * ahead(w, u));
      end
      if (is_token(second_valid[w] && second_counted[w], second_data[w])) begin
        live = 1'b1;
        for (int u = 0; u < NUM_UNITS; u++) arrive[u] |= ARRIVE_W'(UNIT_TRIP * ahead(w, u));
      end
    end
  end

  logic signed [SUM_W-1:0] current_sum;

  always_comb begin
    current_sum = '0;
    for (int u = 0; u < NUM_UNITS; u++)
    current_sum += (current[u] ? excess[u] : '0) + $signed(SUM_W'(carried[u]));
  end

  always_comb begin
    if (!started) assert (current == '0);
    if (started) begin
      assert (current_sum <= 0);
      if (live) assert (current[master]);

      for (int u = 0; u < NUM_UNITS; u++) begin
        logic holder;
        holder = state[u].borrowed != '0 || state[u].lent != '0;

        // only current units have budget out, and a unit visiting is current
        if ((kept_before[u][1:0] != '0 && enable[u]) || issued_before[u][1:0] != '0)
          assert (current[u]);
        if (current[u])
          assert (enable[u] && enable[master]);
          else assert (excess[u] <= 0 && (state[u].rejoin || !holder));

        // a current unit sees the live token again within a trip, and one in rejoin drops it
        if (live && current[u]) begin
          assert (32'(idle[u]) + 32'(arrive[u]) < TRIP);
          if (state[u].rejoin && !active_master[u]) assert (!dropped_first[u]);
        end

        // after a loss, borrowers took the token last
        if (holder) assert (32'(idle[master]) <= 32'(idle[u]) + 32'(round));
        for (int v = 0; v < NUM_UNITS; v++) begin
          if (state[u].borrowed != '0 && current[v] && (state[v].lent != '0 || state[v].rejoin))
            assert (32'(idle[v]) <= 32'(idle[u]) + 32'(round));
        end
      end
    end
  end

endmodule

// Free sanitized pool registers of the units, held for the whole trace.
module tq_formal_pool_cfg
  import tq_pkg::*;
#(
    parameter int unsigned NUM_UNITS = 3,
    parameter int unsigned TRIP = 15
) (
    input  logic                                       clk,
    output logic [          NUM_UNITS-1:0][  MW_W-1:0] base,
    output logic [          NUM_UNITS-1:0][  MW_W-1:0] floor,
    output logic [          NUM_UNITS-1:0][  MW_W-1:0] margin,
    output logic [          NUM_UNITS-1:0][POOL_W-1:0] step,
    output logic [          NUM_UNITS-1:0][POOL_W-1:0] max_borrow,
    output logic [          NUM_UNITS-1:0]             enable,
    output logic [$clog2(NUM_UNITS+1)-1:0]             master,
    output logic [            LEASE_W-1:0]             lease,
    output logic [            ROUND_W-1:0]             round
);

  localparam int unsigned ROUND_MAX = 16;
  localparam int unsigned LEASE_MAX = 24;

  // Flops with neither reset nor initial value start free and never change
  always_ff @(posedge clk) begin
    base       <= base;
    floor      <= floor;
    margin     <= margin;
    step       <= step;
    max_borrow <= max_borrow;
    enable     <= enable;
    master     <= master;
    lease      <= lease;
    round      <= round;
  end

  always_comb begin
    assume (master < NUM_UNITS);
    assume (32'(round) >= TRIP && 32'(round) <= ROUND_MAX);
    assume (32'(lease) >= 32'(round) && 32'(lease) <= LEASE_MAX);
    for (int u = 0; u < NUM_UNITS; u++) begin
      assume (floor[u] <= base[u]);
      assume (step[u] != '0);
      assume (max_borrow[u] != '0);
    end
  end

endmodule

// Harness of one tq_pool with free flits at its input, which proves the checks of the unit alone.
module tq_formal_pool_alone
  import tq_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              commit,
    input logic [  MW_W-1:0] meas_mw,
    input logic              meas_valid,
    input logic              bound,
    input logic              in_valid,
    input logic [FLIT_W-1:0] in_data
);

  localparam int unsigned SUM_W = ELIMIT_W + 2;
  localparam int unsigned AGE_W = 8;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  logic [   MW_W-1:0] base;
  logic [   MW_W-1:0] floor;
  logic [   MW_W-1:0] margin;
  logic [ POOL_W-1:0] step;
  logic [ POOL_W-1:0] max_borrow;
  logic               enable;
  logic               master;
  logic [LEASE_W-1:0] lease;
  logic [ROUND_W-1:0] round;

  tq_formal_pool_cfg #(
      .NUM_UNITS(1),
      .TRIP     (15)
  ) u_cfg (
      .clk       (clk),
      .base      (base),
      .floor     (floor),
      .margin    (margin),
      .step      (step),
      .max_borrow(max_borrow),
      .enable    (enable),
      .master    (),
      .lease     (lease),
      .round     (round)
  );

  // Whether the unit is the master is free as well
  always_ff @(posedge clk) master <= master;

  tq_cfg_if cfg_if ();
  tq_pool_if pool_if ();

  always_comb begin
    cfg_if.cfg                 = tq_csr_pkg::CFG_RESET;
    cfg_if.cfg.pwr_limit       = base;
    cfg_if.cfg.pool_enable     = enable;
    cfg_if.cfg.pool_master     = master;
    cfg_if.cfg.pool_step       = step;
    cfg_if.cfg.pool_margin     = margin;
    cfg_if.cfg.pool_floor      = floor;
    cfg_if.cfg.pool_max_borrow = max_borrow;
    cfg_if.cfg.pool_lease      = lease;
    cfg_if.cfg.pool_round      = round;
    cfg_if.commit              = commit;
    cfg_if.bucket_end          = 1'b0;
    cfg_if.window_end          = 1'b0;
    cfg_if.period_end          = 1'b0;
    cfg_if.bucket              = '0;

    pool_if.meas_mw            = meas_mw;
    pool_if.meas_valid         = meas_valid;
    pool_if.bound              = bound;
  end

  logic              out_valid;
  logic [FLIT_W-1:0] out_data;

  tq_pool u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if),
      .pool_if     (pool_if),
      .ring_valid_i(in_valid),
      .ring_data_i (in_data),
      .ring_valid_o(out_valid),
      .ring_data_o (out_data)
  );

  tq_formal_pool_unit #(
      .SUM_W(SUM_W),
      .AGE_W(AGE_W)
  ) u_check (
      .clk               (clk),
      .started           (started),
      .rst_n             (rst_n),
      .base              (base),
      .floor             (floor),
      .max_borrow        (max_borrow),
      .enable            (enable),
      .active_master     (enable && master),
      .lease             (lease),
      .round             (round),
      .in_valid          (in_valid),
      .in_data           (in_data),
      .out_valid         (out_valid),
      .out_data          (out_data),
      .pool_if           (pool_if),
      .unit_idle         (u_pool.idle_q),
      .unit_lease_seen   (u_pool.lease_seen_q),
      .unit_restore_seen (u_pool.restore_seen_q),
      .unit_first_dropped(u_pool.first_dropped_q),
      .unit_enable       (u_pool.enable_q),
      .unit_master       (u_pool.master_q),
      .unit_issued       (u_pool.issued_q),
      .unit_claim        (u_pool.claim_q),
      .unit_valid        ({u_pool.out_valid_q, u_pool.stage2_valid_q, u_pool.stage1_valid_q}),
      .unit_visit        ({u_pool.visit_write, u_pool.stage1_visit_q}),
      .unit_flit         ({u_pool.stage2_flit_q, u_pool.stage1_flit_q}),
      .kept              (),
      .issued            (),
      .kept_before       (),
      .issued_before     (),
      .flit_before       (),
      .excess            (),
      .idle              (),
      .dropped_first     ()
  );

endmodule
