// Proof of the pool's conservation sum on a ring of three tq_pool units.
module tq_formal_pool
  import tq_pkg::*;
#(
    parameter int unsigned NUM_UNITS = 3,
    parameter int unsigned LEASE_MAX = 2 ** LEASE_W - 1,
    parameter int unsigned ROUND_MAX = 2 ** ROUND_W - 1,
    parameter bit          REACH     = 1'b0
) (
    input logic clk,

    // Resets of each unit alone
    input logic [NUM_UNITS-1:0] rst_n,

    // Loop measurements
    input logic [NUM_UNITS-1:0][MW_W-1:0] meas_mw,
    input logic [NUM_UNITS-1:0]           meas_valid,
    input logic [NUM_UNITS-1:0]           bound,

    // Hops, hop h carrying the output of unit h
    input logic [NUM_UNITS-1:0]             hop_delay,   // through the hop stage
    input logic [NUM_UNITS-1:0]             hop_drop,
    input logic [NUM_UNITS-1:0]             hop_insert,  // a flit of another type on an idle hop
    input logic [NUM_UNITS-1:0][FLIT_W-1:0] hop_foreign
);

  localparam int unsigned UNIT_W = 2;
  localparam int unsigned SUM_W = ELIMIT_W + 2;
  localparam int unsigned UNIT_TRIP = 5;  // decision to decision at the next unit, at most
  localparam int unsigned TRIP = NUM_UNITS * UNIT_TRIP;  // 15 cycles round the ring
  localparam int unsigned ARRIVE_W = 4;

  function automatic logic is_token(input logic valid, input token_t data);
    return valid && data.kind == FLIT_TOKEN;
  endfunction

  function automatic logic [POOL_W-1:0] free_of(input token_t data);
    return data.free;
  endfunction

  // Units between unit from and unit to, going downstream
  function automatic int unsigned ahead(input int unsigned from, input int unsigned to);
    return (to + 2 * NUM_UNITS - from - 1) % NUM_UNITS;
  endfunction

  // START
  // Every unit starts in reset. Later resets are free.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst_n == '0);
  end

  // CONFIGURATION
  logic [NUM_UNITS-1:0][  MW_W-1:0] base;
  logic [NUM_UNITS-1:0][  MW_W-1:0] floor;
  logic [NUM_UNITS-1:0][  MW_W-1:0] margin;
  logic [NUM_UNITS-1:0][POOL_W-1:0] step;
  logic [NUM_UNITS-1:0][POOL_W-1:0] max_borrow;
  logic [NUM_UNITS-1:0]             enable;
  logic [NUM_UNITS-1:0]             master;
  logic [   UNIT_W-1:0]             master_index;
  logic [  LEASE_W-1:0]             lease;
  logic [  ROUND_W-1:0]             round;

  tq_formal_pool_cfg #(
      .NUM_UNITS(NUM_UNITS),
      .ROUND_MIN(TRIP),
      .ROUND_MAX(ROUND_MAX),
      .LEASE_MAX(LEASE_MAX)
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

  // Exactly one unit has POOL_CTRL.MASTER set
  always_comb begin
    assume (master_index < NUM_UNITS);
    for (int u = 0; u < NUM_UNITS; u++) assume (master[u] == (master_index == UNIT_W'(u)));
  end

  always_ff @(posedge clk) master_index <= master_index;

  // UNITS
  logic        [NUM_UNITS-1:0]             in_valid;
  logic        [NUM_UNITS-1:0][FLIT_W-1:0] in_data;
  logic        [NUM_UNITS-1:0]             out_valid;
  logic        [NUM_UNITS-1:0][FLIT_W-1:0] out_data;
  logic        [NUM_UNITS-1:0]             reg_valid;
  token_t      [NUM_UNITS-1:0]             reg_flit;
  logic        [NUM_UNITS-1:0][IDLE_W-1:0] idle;
  logic        [NUM_UNITS-1:0][POOL_W-1:0] borrowed;
  logic        [NUM_UNITS-1:0]             rejoin;
  logic        [NUM_UNITS-1:0]             first_dropped;
  logic signed [    SUM_W-1:0]             excess        [NUM_UNITS];
  logic signed [    SUM_W-1:0]             excess_next   [NUM_UNITS];
  logic        [NUM_UNITS-1:0]             write;
  logic        [NUM_UNITS-1:0]             take;
  logic        [NUM_UNITS-1:0]             issue;
  logic        [NUM_UNITS-1:0]             stage1_valid;
  token_t      [NUM_UNITS-1:0]             stage1_flit;
  logic        [NUM_UNITS-1:0]             stage2_valid;
  token_t      [NUM_UNITS-1:0]             stage2_flit;
  logic        [NUM_UNITS-1:0]             visiting;
  logic        [NUM_UNITS-1:0]             raise;
  logic        [NUM_UNITS-1:0]             lend;
  logic        [NUM_UNITS-1:0]             borrow;
  logic        [NUM_UNITS-1:0]             recall;
  logic        [NUM_UNITS-1:0]             expiry;

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    tq_formal_pool_node u_node (
        .clk          (clk),
        .started      (started),
        .rst_n        (rst_n[u]),
        .base         (base[u]),
        .floor        (floor[u]),
        .margin       (margin[u]),
        .step         (step[u]),
        .max_borrow   (max_borrow[u]),
        .enable       (enable[u]),
        .master       (master[u]),
        .lease        (lease),
        .round        (round),
        .meas_mw      (meas_mw[u]),
        .meas_valid   (meas_valid[u]),
        .bound        (bound[u]),
        .in_valid     (in_valid[u]),
        .in_data      (in_data[u]),
        .out_valid    (out_valid[u]),
        .out_data     (out_data[u]),
        .reg_valid    (reg_valid[u]),
        .reg_flit     (reg_flit[u]),
        .idle         (idle[u]),
        .borrowed     (borrowed[u]),
        .rejoin       (rejoin[u]),
        .first_dropped(first_dropped[u]),
        .excess       (excess[u]),
        .excess_next  (excess_next[u]),
        .write        (write[u]),
        .take         (take[u]),
        .issue        (issue[u]),
        .stage1_valid (stage1_valid[u]),
        .stage1_flit  (stage1_flit[u]),
        .stage2_valid (stage2_valid[u]),
        .stage2_flit  (stage2_flit[u]),
        .visiting     (visiting[u]),
        .raise        (raise[u]),
        .lend         (lend[u]),
        .borrow       (borrow[u]),
        .recall       (recall[u]),
        .expiry       (expiry[u])
    );
  end

  // HOPS
  // A hop passes a flit on in the cycle it leaves the unit, or one cycle later through its stage.
  // A flit that finds the stage full goes through it as well, so flits keep their order and
  // one leaves per cycle. Any flit that leaves may be lost, and a flit of another type may take
  // an idle slot.
  logic [NUM_UNITS-1:0]             hop_valid = '0;
  logic [NUM_UNITS-1:0][FLIT_W-1:0] hop_data;
  logic [NUM_UNITS-1:0]             leave_valid;
  logic [NUM_UNITS-1:0][FLIT_W-1:0] leave_data;
  logic [NUM_UNITS-1:0]             into_stage;

  always_comb begin
    for (int h = 0; h < NUM_UNITS; h++) begin
      into_stage[h] = out_valid[h] && (hop_valid[h] || hop_delay[h]);
      if (hop_valid[h]) begin
        leave_valid[h] = 1'b1;
        leave_data[h]  = hop_data[h];
      end else if (out_valid[h] && !hop_delay[h]) begin
        leave_valid[h] = 1'b1;
        leave_data[h]  = out_data[h];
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
      hop_valid[h] <= into_stage[h];
      hop_data[h]  <= out_data[h];
    end
  end

  // TOKENS
  // A token is counted where it is held: the first or second stage of a unit, its output, the
  // stage of the hop after it, or the input register of the next unit. A token on a hop that
  // bypasses the stage is counted at the output of the unit before.
  logic [NUM_UNITS-1:0][4:0] held;  // next input register, hop stage, output, second, first stage
  logic [NUM_UNITS-1:0][4:0][POOL_W-1:0] held_free;
  logic live;
  logic [3:0] tokens;
  logic [POOL_W-1:0] free;
  logic [NUM_UNITS-1:0][ARRIVE_W-1:0] arrive;  // cycles until the token is decided on, at most

  always_comb begin
    live   = 1'b0;
    tokens = '0;
    free   = '0;
    arrive = '0;
    for (int w = 0; w < NUM_UNITS; w++) begin
      int unsigned down;
      down = (w + 1) % NUM_UNITS;
      held[w] = {
        is_token(stage1_valid[w], stage1_flit[w]),
        is_token(stage2_valid[w], stage2_flit[w]),
        is_token(out_valid[w], out_data[w]),
        is_token(hop_valid[w], hop_data[w]),
        is_token(reg_valid[down], reg_flit[down])
      };
      held_free[w] = {
        free_of(stage1_flit[w]),
        free_of(stage2_flit[w]),
        free_of(out_data[w]),
        free_of(hop_data[w]),
        free_of(reg_flit[down])
      };
      for (int k = 0; k < 5; k++) begin
        if (held[w][k]) begin
          live = 1'b1;
          free |= held_free[w][k];
          for (int u = 0; u < NUM_UNITS; u++) arrive[u] |= ARRIVE_W'(k + UNIT_TRIP * ahead(w, u));
        end
        tokens += 4'(held[w][k]);
      end
    end
  end

  // CONSERVATION SUM
  // Taken as the sum of E - PWR_LIMIT over the units plus the free budget in flight, against 0.
  // The checks of the unit prove that E - PWR_LIMIT is B - Lt, or the floor less PWR_LIMIT in
  // rejoin, and the sum is taken in that form.
  logic signed [SUM_W-1:0] total;

  always_comb begin
    total = $signed(SUM_W'(free));
    for (int u = 0; u < NUM_UNITS; u++) total += excess[u];
  end

  always_comb begin
    if (started) begin
      assert (total <= 0);
    end else begin
      assert (hop_valid == '0);
    end
  end

  // BUDGET OUT OF THE POOL
  // Budget out belongs to the units that took the token issued last and to the token itself,
  // and these units keep it in balance. Every other unit holds E at or below PWR_LIMIT.
  logic        [NUM_UNITS-1:0] current;
  logic                        issued;
  logic signed [    SUM_W-1:0] current_sum;

  tq_formal_pool_track #(
      .NUM_UNITS(NUM_UNITS),
      .TRIP     (TRIP),
      .ARRIVE_W (ARRIVE_W)
  ) u_track (
      .clk          (clk),
      .started      (started),
      .rst_n        (rst_n),
      .enable       (enable),
      .master       (master),
      .idle         (idle),
      .borrowed     (borrowed),
      .rejoin       (rejoin),
      .first_dropped(first_dropped),
      .take         (take),
      .issue        (issue),
      .visiting     (visiting),
      .raise        (raise),
      .excess       (excess),
      .live         (live),
      .tokens       (tokens),
      .arrive       (arrive),
      .current      (current)
  );

  assign issued = (issue & rst_n) != '0;

  // SHARES
  // The current units and the token each hold a share of the budget out, and the shares never
  // add up above 0. The sum itself follows from the shares by a lemma on the arithmetic alone,
  // because no solver finished the induction step on the sum directly.
  logic signed [SUM_W-1:0] share[NUM_UNITS];
  logic signed [SUM_W-1:0] token_share;

  tq_formal_pool_share #(
      .NUM_UNITS(NUM_UNITS),
      .SUM_W    (SUM_W)
  ) u_share (
      .clk        (clk),
      .started    (started),
      .rst_n      (rst_n),
      .current    (current),
      .borrowed   (borrowed),
      .live       (live),
      .issued     (issued),
      .write      (write),
      .excess     (excess),
      .excess_next(excess_next),
      .share      (share),
      .token_share(token_share)
  );

  tq_formal_pool_balance #(
      .NUM_UNITS(NUM_UNITS),
      .SUM_W    (SUM_W)
  ) u_balance (
      .started    (started),
      .share      (share),
      .token_share(token_share),
      .free       (free)
  );

  tq_formal_pool_sum #(
      .NUM_UNITS(NUM_UNITS),
      .SUM_W    (SUM_W)
  ) u_sum (
      .current    (current),
      .excess     (excess),
      .share      (share),
      .token_share(token_share),
      .free       (free),
      .current_sum(current_sum)
  );

  always_comb begin
    if (started) assert (current_sum <= 0);
  end

  // REACHED STATES
  logic lost;  // the token is lost on a hop with budget borrowed

  always_comb begin
    lost = 1'b0;
    for (int h = 0; h < NUM_UNITS; h++)
    lost |= leave_valid[h] && hop_drop[h] && is_token(1'b1, leave_data[h]) && borrowed != '0;
  end

  // The search for the trace is narrowed to one register setting, hops without a stage and no
  // flits of another type. Measurements, losses and resets stay free.
  if (REACH) begin : g_reach
    always_comb begin
      assume (lease == LEASE_W'(15) && round == ROUND_W'(15) && master_index == '0);
      assume (enable == '1 && hop_delay == '0 && hop_insert == '0);
      for (int u = 0; u < NUM_UNITS; u++) begin
        assume (base[u] == MW_W'(10000) && floor[u] == MW_W'(2000) && margin[u] == MW_W'(500));
        assume (step[u] == POOL_W'(250) && max_borrow[u] == POOL_W'(4000));
      end
    end

    tq_formal_pool_reach #(
        .NUM_UNITS(NUM_UNITS)
    ) u_reach (
        .clk     (clk),
        .started (started),
        .rst_n   (rst_n),
        .lend    (lend),
        .borrow  (borrow),
        .recall  (recall),
        .expiry  (expiry),
        .visiting(visiting),
        .lost    (lost),
        .issued  (issued)
    );
  end

endmodule

// One tq_pool with its checks, and the state the proof of the ring reads.
module tq_formal_pool_node
  import tq_pkg::*;
(
    input logic clk,
    input logic started,
    input logic rst_n,

    input logic [   MW_W-1:0] base,
    input logic [   MW_W-1:0] floor,
    input logic [   MW_W-1:0] margin,
    input logic [ POOL_W-1:0] step,
    input logic [ POOL_W-1:0] max_borrow,
    input logic               enable,
    input logic               master,
    input logic [LEASE_W-1:0] lease,
    input logic [ROUND_W-1:0] round,

    input logic [MW_W-1:0] meas_mw,
    input logic            meas_valid,
    input logic            bound,

    input  logic              in_valid,
    input  logic [FLIT_W-1:0] in_data,
    output logic              out_valid,
    output logic [FLIT_W-1:0] out_data,
    output logic              reg_valid,  // input register
    output token_t            reg_flit,

    output logic        [  IDLE_W-1:0] idle,
    output logic        [  POOL_W-1:0] borrowed,
    output logic                       rejoin,
    output logic                       first_dropped,
    output logic signed [ELIMIT_W+1:0] excess,         // E - PWR_LIMIT, as the checks take it
    output logic signed [ELIMIT_W+1:0] excess_next,
    output logic                       write,
    output logic                       take,
    output logic                       issue,
    output logic                       stage1_valid,
    output token_t                     stage1_flit,
    output logic                       stage2_valid,
    output token_t                     stage2_flit,
    output logic                       visiting,
    output logic                       raise,
    output logic                       lend,
    output logic                       borrow,
    output logic                       recall,
    output logic                       expiry
);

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
    cfg_if.commit              = 1'b0;
    cfg_if.bucket_end          = 1'b0;
    cfg_if.window_end          = 1'b0;
    cfg_if.period_end          = 1'b0;
    cfg_if.bucket              = '0;

    pool_if.meas_mw            = meas_mw;
    pool_if.meas_valid         = meas_valid;
    pool_if.bound              = bound;
  end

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

  assign reg_valid     = u_pool.in_valid_q;
  assign reg_flit      = u_pool.in_flit_q;
  assign idle          = u_pool.idle_q;
  assign borrowed      = u_pool.borrowed_q;
  assign rejoin        = u_pool.rejoin_q;
  assign first_dropped = u_pool.first_dropped_q;
  assign take          = u_pool.take;
  assign issue         = u_pool.issue;
  assign stage1_valid  = u_pool.stage1_valid_q;
  assign stage1_flit   = u_pool.stage1_flit_q;
  assign stage2_valid  = u_pool.stage2_valid_q;
  assign stage2_flit   = u_pool.stage2_flit_q;
  assign visiting      = u_pool.stage1_visit_q || u_pool.visit_write;
  assign raise         = u_pool.restore || (u_pool.rejoin_q && u_pool.past_regen);
  assign lend          = rst_n && u_pool.lend;
  assign borrow        = rst_n && u_pool.borrow;
  assign recall        = rst_n && u_pool.recall_raised;
  assign expiry        = rst_n && u_pool.expiry && u_pool.borrowed_q != '0;

  // CHECKS
  tq_formal_pool_view pool ();

  assign pool.ring_valid      = in_valid;
  assign pool.ring_data       = in_data;
  assign pool.base            = base;
  assign pool.floor           = floor;
  assign pool.max_borrow      = max_borrow;
  assign pool.enable          = enable;
  assign pool.active_master   = enable && master;
  assign pool.lease           = lease;
  assign pool.round           = round;
  assign pool.in_valid        = u_pool.in_valid_q;
  assign pool.in_data         = u_pool.in_flit_q;
  assign pool.out_valid       = out_valid;
  assign pool.out_data        = out_data;
  assign pool.limit_out       = pool_if.limit;
  assign pool.in_use_out      = pool_if.in_use;
  assign pool.rejoin_out      = pool_if.rejoin;
  assign pool.events          = pool_if.events;
  assign pool.state           = pool_if.state;
  assign pool.idle            = u_pool.idle_q;
  assign pool.lease_seen      = u_pool.lease_seen_q;
  assign pool.restore_seen    = u_pool.restore_seen_q;
  assign pool.rejoin          = u_pool.rejoin_q;
  assign pool.first_dropped_q = u_pool.first_dropped_q;
  assign pool.issued          = u_pool.issued_q;
  assign pool.enable_q        = u_pool.enable_q;
  assign pool.master_q        = u_pool.master_q;
  assign pool.borrowed        = u_pool.borrowed_q;
  assign pool.lent            = u_pool.lent_q;
  assign pool.claim           = u_pool.claim_q;
  assign pool.limit           = u_pool.limit;
  assign pool.take            = u_pool.take;
  assign pool.issue           = u_pool.issue;
  assign pool.dropped         = u_pool.dropped;
  assign pool.stage1_valid    = u_pool.stage1_valid_q;
  assign pool.stage1_visit    = u_pool.stage1_visit_q;
  assign pool.stage1_flit     = u_pool.stage1_flit_q;
  assign pool.stage2_valid    = u_pool.stage2_valid_q;
  assign pool.stage2_flit     = u_pool.stage2_flit_q;
  assign pool.out_valid_q     = u_pool.out_valid_q;
  assign pool.out_flit        = u_pool.out_flit_q;
  assign pool.write           = u_pool.visit_write;
  assign pool.visit_borrowed  = u_pool.u_visit.borrowed_q;
  assign pool.visit_lent      = u_pool.u_visit.lent_q;
  assign pool.visit_claim     = u_pool.u_visit.claim_q;
  assign pool.visit_free      = u_pool.u_visit.free_q;
  assign pool.visit_recall    = u_pool.u_visit.recall_q;
  assign pool.borrowed_next   = u_pool.borrowed_next;
  assign pool.lent_next       = u_pool.lent_next;
  assign pool.claim_next      = u_pool.claim_next;
  assign pool.free_next       = u_pool.free_next;
  assign pool.lend            = u_pool.lend;
  assign pool.borrow          = u_pool.borrow;
  assign pool.recall          = u_pool.recall_raised;
  assign pool.expiry          = u_pool.expiry;
  assign pool.issue_epoch     = u_pool.new_token.epoch;

  assign excess      = pool.excess;
  assign excess_next = pool.excess_next;
  assign write       = u_pool.visit_write;

  tq_formal_pool_unit u_check (
      .clk    (clk),
      .started(started),
      .rst_n  (rst_n),
      .pool   (pool)
  );

  tq_formal_pool_ports u_ports (
      .clk    (clk),
      .started(started),
      .rst_n  (rst_n),
      .pool   (pool)
  );

endmodule

// Free pool registers, held for the whole trace.
module tq_formal_pool_cfg
  import tq_pkg::*;
#(
    parameter int unsigned NUM_UNITS = 3,
    parameter int unsigned ROUND_MIN = 8,
    parameter int unsigned ROUND_MAX = 2 ** ROUND_W - 1,
    parameter int unsigned LEASE_MAX = 2 ** LEASE_W - 1
) (
    input  logic                             clk,
    output logic [NUM_UNITS-1:0][  MW_W-1:0] base,
    output logic [NUM_UNITS-1:0][  MW_W-1:0] floor,
    output logic [NUM_UNITS-1:0][  MW_W-1:0] margin,
    output logic [NUM_UNITS-1:0][POOL_W-1:0] step,
    output logic [NUM_UNITS-1:0][POOL_W-1:0] max_borrow,
    output logic [NUM_UNITS-1:0]             enable,
    output logic [NUM_UNITS-1:0]             master,
    output logic [  LEASE_W-1:0]             lease,
    output logic [  ROUND_W-1:0]             round
);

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

  // Values the registers can hold: POOL_ROUND at least ROUND_MIN, POOL_LEASE at least POOL_ROUND
  // and POOL_STEP at least 1
  always_comb begin
    assume (32'(round) >= ROUND_MIN && 32'(round) <= ROUND_MAX);
    assume (32'(lease) >= 32'(round) && 32'(lease) <= LEASE_MAX);
    for (int u = 0; u < NUM_UNITS; u++) assume (step[u] != '0);
  end

endmodule

// One tq_pool with free flits, resets and measurements at its inputs.
module tq_formal_pool_alone
  import tq_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [  MW_W-1:0] meas_mw,
    input logic              meas_valid,
    input logic              bound,
    input logic              in_valid,
    input logic [FLIT_W-1:0] in_data
);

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
      .NUM_UNITS(1)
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

  tq_formal_pool_node u_node (
      .clk          (clk),
      .started      (started),
      .rst_n        (rst_n),
      .base         (base),
      .floor        (floor),
      .margin       (margin),
      .step         (step),
      .max_borrow   (max_borrow),
      .enable       (enable),
      .master       (master),
      .lease        (lease),
      .round        (round),
      .meas_mw      (meas_mw),
      .meas_valid   (meas_valid),
      .bound        (bound),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .out_valid    (),
      .out_data     (),
      .reg_valid    (),
      .reg_flit     (),
      .idle         (),
      .borrowed     (),
      .rejoin       (),
      .first_dropped(),
      .excess       (),
      .excess_next  (),
      .write        (),
      .take         (),
      .issue        (),
      .stage1_valid (),
      .stage1_flit  (),
      .stage2_valid (),
      .stage2_flit  (),
      .visiting     (),
      .raise        (),
      .lend         (),
      .borrow       (),
      .recall       (),
      .expiry       ()
  );

endmodule
