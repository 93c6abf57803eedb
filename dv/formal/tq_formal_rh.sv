// Formal harness of tq_rh_steer: the hot-activate bound per rank under free settings and passes.
module tq_formal_rh
  import tq_pkg::*;
#(
    parameter int unsigned GAP_MAX   = (1 << RH_GAP_W) - 1,    // largest RH_GAP committed
    parameter int unsigned BURST_MAX = (1 << RH_BURST_W) - 1,  // largest RH_BURST committed
    parameter int unsigned COUNT_W   = 8,  // counters of the literal bound, intervals below 2^COUNT_W
    parameter bit          LITERAL   = 1'b1,  // assert the bound as written too
    parameter bit          REACH     = 1'b0  // fail once a rank meets the bound over two gaps
) (
    input logic clk,
    input logic rst_n,

    // Free timebase, commits and passes
    input logic                                bucket_end,
    input logic                                commit_request,
    input logic                                commit_mode,    // MODE bit 5
    input logic [                 RAA_W-1:0]   commit_hot,
    input logic [              RH_GAP_W-1:0]   commit_gap,
    input logic [            RH_BURST_W-1:0]   commit_burst,
    input logic [                 RAA_W-1:0]   commit_raammt,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hot_pass,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] start          // opens the interval of a rank
);

  localparam int unsigned SLACK_W = RH_BURST_W + 3;
  localparam int unsigned SPAN_W = RH_GAP_W + 1;
  localparam int unsigned GAP_BITS = $clog2(GAP_MAX + 1);
  localparam int unsigned PRODUCT_W = 2 * COUNT_W + GAP_BITS;

  typedef logic signed [SLACK_W-1:0] slack_t;
  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic signed [COUNT_W+SLACK_W:0] count_t;

  localparam slack_t SLACK_MAX = slack_t'(1 << RH_BURST_W);  // above RH_BURST
  localparam logic [COUNT_W-1:0] COUNT_TOP = '1;

  // INITIAL RESET
  logic past_first = 1'b0;

  always_ff @(posedge clk) past_first <= 1'b1;

  always_comb begin
    if (!past_first) assume (!rst_n);
    if (!rst_n) assume (!bucket_end);
  end

  // ACTIVE REGISTERS
  // Reset values at reset, and a commit at a bucket end replaces the steering fields and RAAMMT
  cfg_t active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= tq_csr_pkg::CFG_RESET;
    end else if (bucket_end && commit_request) begin
      active.mode[MODE_RH_STEER] <= commit_mode;
      active.rh_hot              <= commit_hot;
      active.rh_gap              <= commit_gap;
      active.rh_burst            <= commit_burst;
      active.raammt              <= commit_raammt;
    end
  end

  // Sanitized ranges, assumed on the registers so the induction never starts out of range. A
  // reduced range still lets the reset values stand until the first commit.
  logic reset_values;

  assign reset_values = !active.mode[MODE_RH_STEER] &&
      active.rh_gap == tq_csr_pkg::CFG_RESET.rh_gap && active.rh_burst == tq_csr_pkg::CFG_RESET.rh_burst;

  always_comb begin
    assume (active.rh_hot != '0 && active.rh_hot < active.raammt);
    assume (active.rh_gap != '0 && active.rh_burst != '0);
    assume (reset_values || (32'(active.rh_gap) <= GAP_MAX && 32'(active.rh_burst) <= BURST_MAX));
  end

  // UNIT
  tq_cfg_if cfg_if ();
  tq_issue_if issue_if ();
  tq_rh_if rh_if ();

  assign cfg_if.cfg        = active;
  assign cfg_if.commit     = rst_n && bucket_end && commit_request;
  assign cfg_if.bucket_end = bucket_end;
  assign cfg_if.window_end = 1'b0;
  assign cfg_if.period_end = 1'b0;
  assign cfg_if.bucket     = '0;

  tq_formal_issue u_issue (
      .lane_valid ('0),
      .lane_act   ('0),
      .lane_other ('0),
      .lane_rank  ('0),
      .lane_bg    ('0),
      .lane_ba    ('0),
      .lane_slot  ('0),
      .lane_forced('0),
      .lane_tenant('0),
      .stalled    ('0),
      .hot_pass   (hot_pass),
      .issue_if   (issue_if)
  );

  tq_rh_steer u_steer (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_if  (cfg_if.unit),
      .issue_if(issue_if.unit),
      .rh_if   (rh_if.steer)
  );

  // STATE OF THE UNIT
  // The bucket never exceeds the RH_BURST of the cycle before and never falls below -255, the
  // permit follows the bucket, and the gap in force is at least one cycle.
  logic [RH_BURST_W-1:0] burst_q;

  always_ff @(posedge clk) burst_q <= active.rh_burst;

  logic signed [RH_TOKEN_W-1:0] token_low;

  assign token_low = -RH_TOKEN_W'((1 << RH_BURST_W) - 1);

  always_comb begin
    if (rst_n && past_first) begin
      assert (rh_if.gap != '0);
      assert (!rh_if.in_force || 32'(rh_if.gap) <= GAP_MAX);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          assert (signed'(u_steer.tokens_q[s][r]) <= signed'(RH_TOKEN_W'(burst_q)));
          assert (signed'(u_steer.tokens_q[s][r]) >= token_low);
          assert (rh_if.permit[s][r] == (!rh_if.in_force || signed'(u_steer.tokens_q[s][r]) > 0));
        end
      end
    end
  end

  // HOT-ACTIVATE BOUND PER RANK
  // A free start opens an interval of a rank in a cycle in force, and it runs while M stays 1.
  // P counts the rank's charges in cycles with its permit at 1. The claim is, in every cycle c of
  // the interval, P(t0..c) <= Bmax + ceil((c - t0) / Gmin), with Gmin the smallest gap in force
  // in the interval and Bmax the largest RH_BURST of the interval and the cycle before it.
  //
  // It is proved through a shadow bucket that holds Bmax at the start, gains a tick at the start
  // and then whenever Gmin cycles have passed since the last one, loses one at each counted
  // charge, and is capped at 2^RH_BURST_W. The ticks of the first c - t0 cycles are at most
  // ceil((c - t0) / Gmin), so a shadow bucket that covers every charge gives the claim. The cap
  // keeps the state finite, and because it sits above RH_BURST + 1 it never takes a tick that the
  // unit's bucket could still use.
  //
  // The claim itself is also asserted, with counters of COUNT_W bits, for intervals of fewer than
  // 2^COUNT_W cycles, and the lemmas below tie the two together.
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      logic                             armed_q;
      slack_t                           slack_q;  // shadow bucket, before this cycle's gain
      logic        [RH_BURST_W-1:0]     burst_max_q;
      logic        [  RH_GAP_W-1:0]     gap_min_q;
      logic        [  RH_GAP_W-1:0]     tick_count_q;  // cycles since the last tick
      logic        [   COUNT_W-1:0]     length_q;  // c - t0
      logic        [   COUNT_W-1:0]     ticks_q;  // ticks in t0..c-1
      logic        [   COUNT_W-1:0]     passes_q;  // counted charges in t0..c-1
      logic                             long_q;  // the counters have topped out

      logic                             opening;
      logic                             running;
      logic                             counted;
      logic        [RH_BURST_W-1:0]     burst_max;
      logic        [  RH_GAP_W-1:0]     gap_min;
      slack_t                           budget;
      logic                             tick;
      slack_t                           slack_next;
      logic        [   COUNT_W-1:0]     length;
      logic        [   COUNT_W-1:0]     ticks;
      logic        [     COUNT_W:0]     passes;
      logic                             long_run;

      always_comb begin
        opening   = rst_n && rh_if.in_force && start[s][r] && !armed_q;
        running   = opening || (rst_n && armed_q && rh_if.in_force);
        counted   = hot_pass[s][r] && rh_if.permit[s][r] && rh_if.in_force;
        burst_max = (active.rh_burst > (opening ? burst_q : burst_max_q)) ? active.rh_burst :
            (opening ? burst_q : burst_max_q);
        gap_min   = (!opening && gap_min_q < rh_if.gap) ? gap_min_q : rh_if.gap;
        budget    = opening ? slack_t'(burst_max) :
            slack_q + slack_t'(burst_max) - slack_t'(burst_max_q);
        tick      = opening || SPAN_W'(tick_count_q) + 1'b1 >= SPAN_W'(gap_min);
        slack_next = budget + slack_t'(tick) - slack_t'(counted);
        if (slack_next > SLACK_MAX) slack_next = SLACK_MAX;
        length    = opening ? '0 : length_q;
        ticks     = opening ? '0 : ticks_q;
        passes    = (COUNT_W + 1)'(opening ? '0 : passes_q) + (COUNT_W + 1)'(counted);
        long_run  = !opening && long_q;
      end

      always_ff @(posedge clk) begin
        armed_q      <= running;
        slack_q      <= slack_next;
        burst_max_q  <= burst_max;
        gap_min_q    <= gap_min;
        tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
        length_q     <= length + 1'b1;
        ticks_q      <= ticks + COUNT_W'(tick);
        passes_q     <= passes[COUNT_W-1:0];
        long_q       <= long_run || length == COUNT_TOP - 1'b1;
      end

      always_comb begin
        if (past_first && running) begin
          // The bound: the shadow bucket covers the charge
          assert (budget >= slack_t'(counted));

          // The claim as written, while the counters hold
          if (LITERAL && !long_run && passes > (COUNT_W + 1)'(burst_max)) begin
            assert (product_t'(passes - (COUNT_W + 1)'(burst_max) - 1'b1) *
                    product_t'(gap_min[GAP_BITS-1:0]) < product_t'(length));
          end
        end

        // Reach: the bound is met exactly, with Gmin of two cycles or more, over an interval
        // that holds two refills at least. A bounded run must fail here.
        if (REACH && past_first && running && counted && !long_run && gap_min > 1 &&
            32'(length) >= 2 * 32'(gap_min) && passes > (COUNT_W + 1)'(burst_max)) begin
          assert (product_t'(passes - (COUNT_W + 1)'(burst_max)) *
                  product_t'(gap_min[GAP_BITS-1:0]) < product_t'(length));
        end

        if (past_first && rst_n && armed_q) begin
          // The shadow bucket holds the unit's, one more unless its tick is no later
          assert (slack_q > slack_t'(signed'(u_steer.tokens_q[s][r])) ||
                  (slack_q == slack_t'(signed'(u_steer.tokens_q[s][r])) &&
                   tick_count_q >= u_steer.count_q));
          assert (slack_q >= 0);
          assert (gap_min_q != '0);
          assert (burst_max_q >= burst_q);

          // The ticks are at least Gmin apart, and the shadow bucket holds no more than
          // Bmax + ticks - P
          if (LITERAL && !long_q) begin
            assert (ticks_q != '0);
            assert (length_q != '0 && passes_q <= length_q);
            assert (32'(gap_min_q) <= GAP_MAX && 32'(tick_count_q) < GAP_MAX);
            assert (product_t'(ticks_q - 1'b1) * product_t'(gap_min_q[GAP_BITS-1:0]) +
                    product_t'(tick_count_q[GAP_BITS-1:0]) < product_t'(length_q));
            assert (count_t'(slack_q) <=
                    count_t'(burst_max_q) + count_t'(ticks_q) - count_t'(passes_q));
          end
        end
      end
    end
  end

endmodule
