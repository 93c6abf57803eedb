// Bound checks of tq_rh_steer on its ramp, buckets, permits and the hot-activate bound per rank.
module tq_rh_steer_chk
  import tq_pkg::*;
#(
    parameter int unsigned HISTORY = 48  // cycles of the exhaustive interval check
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      mode_req,    // MODE bit 5
    input logic        [          RAA_W-1:0]                         hot_req,     // RH_HOT
    input logic        [       RH_GAP_W-1:0]                         gap_req,     // RH_GAP
    input logic        [     RH_BURST_W-1:0]                         burst,       // RH_BURST
    input logic                                                      bucket_end,
    input logic        [      NUM_SUBCH-1:0][NUM_RANKS-1:0]          hot_pass,
    input logic signed [      NUM_SUBCH-1:0][NUM_RANKS-1:0][RH_TOKEN_W-1:0] tokens,
    input logic        [       RH_GAP_W-1:0]                         count,       // refill timer
    input logic        [      NUM_SUBCH-1:0][NUM_RANKS-1:0]          permit,
    input logic        [          RAA_W-1:0]                         hot_level,
    input logic                                                      in_force,
    input logic        [       RH_GAP_W-1:0]                         gap,
    input logic        [      NUM_SUBCH-1:0][NUM_RANKS-1:0]          dropped
);

  localparam int RESET_HOT = int'(tq_csr_pkg::CFG_RESET.rh_hot);
  localparam int RESET_GAP = int'(tq_csr_pkg::CFG_RESET.rh_gap);
  localparam int TOKEN_LOW = -((1 << RH_BURST_W) - 1);

  // Failures are counted for testbenches that run on past the first one. The bound counts its
  // own.
  int unsigned failures = 0;
  int unsigned bound_failures = 0;

  function automatic int token_of(input logic [RH_TOKEN_W-1:0] value);
    return int'(signed'(value));
  endfunction

  // SHADOW REFILL TIMER
  int   shadow_count;
  logic shadow_refill;

  assign shadow_refill = shadow_count + 1 >= int'(gap);

  always_ff @(posedge clk) begin
    if (!rst_n || shadow_refill) shadow_count <= 0;
    else shadow_count <= shadow_count + 1;
  end

  // INPUTS OF THE PREVIOUS CYCLE
  logic                                live_q;  // the previous cycle was out of reset
  logic                                mode_q;
  int                                  hot_req_q;
  int                                  gap_req_q;
  int                                  burst_q;
  logic                                bucket_end_q;
  logic                                refill_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hot_pass_q;
  int                                  tokens_q   [NUM_SUBCH][NUM_RANKS];
  logic                                in_force_q;
  int                                  hot_q;
  int                                  gap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
    mode_q       <= mode_req;
    hot_req_q    <= int'(hot_req);
    gap_req_q    <= int'(gap_req);
    burst_q      <= int'(burst);
    bucket_end_q <= bucket_end;
    refill_q     <= shadow_refill;
    hot_pass_q   <= hot_pass;
    in_force_q   <= in_force;
    hot_q        <= int'(hot_level);
    gap_q        <= int'(gap);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) tokens_q[s][r] <= token_of(tokens[s][r]);
    end
  end

  // RAMP OF THE SETTINGS IN FORCE
  // The rows of the table, first match, from the values of the previous cycle
  logic expect_mode;
  int   expect_hot;
  int   expect_gap;
  logic ramp_wrong;
  logic release_wrong;
  logic halving_wrong;

  always_comb begin
    logic release_pending;
    int   lower;
    int   half;
    release_pending = in_force_q && (!mode_q || hot_req_q > hot_q);
    lower = (hot_req_q < hot_q) ? hot_req_q : hot_q;
    half = (gap_q / 2 > 1) ? gap_q / 2 : 1;
    if (!in_force_q) begin
      expect_mode = mode_q;
      expect_hot  = hot_req_q;
      expect_gap  = gap_req_q;
    end else if (release_pending && gap_q == 1) begin
      expect_mode = mode_q;
      expect_hot  = hot_req_q;
      expect_gap  = gap_q;
    end else if (release_pending) begin
      expect_mode = 1'b1;
      expect_hot  = lower;
      expect_gap  = bucket_end_q ? half : gap_q;
    end else begin
      expect_mode = 1'b1;
      expect_hot  = lower;
      if (gap_req_q >= gap_q) expect_gap = gap_req_q;
      else if (bucket_end_q) expect_gap = (gap_req_q > half) ? gap_req_q : half;
      else expect_gap = gap_q;
    end
    ramp_wrong = live_q && (in_force != expect_mode || int'(hot_level) != expect_hot ||
                            int'(gap) != expect_gap);

    // Steering ends only from a gap of one cycle, and in force the gap falls at most by half,
    // and only at a bucket end
    release_wrong = live_q && in_force_q && !in_force && gap_q != 1;
    halving_wrong = live_q && in_force_q && int'(gap) < gap_q &&
        (!bucket_end_q || int'(gap) < gap_q / 2);
  end

  // BUCKETS
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] step_wrong;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] cap_wrong;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] floor_wrong;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] dropped_wrong;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] permit_wrong;
  logic                                timer_wrong;
  logic                                reset_wrong;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        int  kept;
        int  floor_q;
        int  expected;
        int  now;
        logic drop;
        now = token_of(tokens[s][r]);
        floor_q = in_force_q ? -burst_q : 0;
        kept = tokens_q[s][r] + int'(refill_q);
        drop = hot_pass_q[s][r] && kept - 1 < floor_q;
        if (hot_pass_q[s][r] && !drop) expected = kept - 1;
        else expected = kept;
        if (expected > burst_q) expected = burst_q;

        step_wrong[s][r] = live_q && now != expected;
        cap_wrong[s][r] = live_q && now > burst_q;
        floor_wrong[s][r] = now < TOKEN_LOW ||
            (live_q && hot_pass_q[s][r] && now < kept && now < floor_q);
        dropped_wrong[s][r] = live_q && dropped[s][r] != (drop && in_force_q);
        permit_wrong[s][r] = permit[s][r] != (!in_force || now > 0);
      end
    end
    timer_wrong = int'(count) != shadow_count;
    reset_wrong = !live_q && (in_force || int'(hot_level) != RESET_HOT ||
                              int'(gap) != RESET_GAP || tokens != '0 || permit != '1 ||
                              dropped != '0 || count != '0);
  end

  // HOT-ACTIVATE BOUND
  // With M = 1 throughout an interval of t cycles, P <= Bmax + ceil((t - 1) / Gmin), where P
  // counts the charges of the rank in cycles with its permit at 1. The gate refuses a hot activate
  // when the permit is 0 unless it is forced or its rank is under the minimum share, so every pass
  // that the bound covers is among these charges. Minimum share is not on the issue bus, so the
  // count keeps forced and minimum-share passes that met a permit of 1, which only tightens it.
  // Bmax is taken over the interval and the cycle before it, whose RH_BURST capped the bucket.
  //
  // Two checks. The history holds the last HISTORY cycles, and every interval that ends in this
  // cycle and fits in it is summed with its own Gmin and Bmax. The running count covers every
  // interval of any length in which M, RH_GAP in force and RH_BURST stay constant (RH_BURST in
  // the cycle before the interval included): with integer counts the bound reads
  // G * P <= G * (B + 1) + (t - 1) - 1, so the largest G * P - (t - 1) over the intervals ending
  // in this cycle follows the recurrence W = G * p + max(0, W - 1). A cycle in which RH_BURST
  // changed starts no interval of the count, and W = 0 stands for no interval.
  logic [HISTORY-1:0] valid_hist;  // out of reset and in force, newest first
  int                 gap_hist     [HISTORY];
  int                 burst_hist   [HISTORY+1];
  logic [HISTORY-1:0] pass_hist    [NUM_SUBCH][NUM_RANKS];
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] counted;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] window_wrong;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] running_wrong;
  longint                              running        [NUM_SUBCH][NUM_RANKS];
  longint                              running_next   [NUM_SUBCH][NUM_RANKS];
  logic                                steady;  // settings of the running count unchanged

  assign counted = hot_pass & permit & {(NUM_SUBCH * NUM_RANKS) {in_force}};
  assign steady  = live_q && in_force_q && int'(gap) == gap_q && int'(burst) == burst_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_hist <= '0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) running[s][r] <= 0;
      end
    end else begin
      valid_hist <= {valid_hist[HISTORY-2:0], in_force};
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) running[s][r] <= running_next[s][r];
      end
    end
    for (int k = HISTORY - 1; k > 0; k--) gap_hist[k] <= gap_hist[k-1];
    for (int k = HISTORY; k > 0; k--) burst_hist[k] <= burst_hist[k-1];
    gap_hist[0]   <= int'(gap);
    burst_hist[0] <= int'(burst);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        pass_hist[s][r] <= {pass_hist[s][r][HISTORY-2:0], counted[s][r]};
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        int     passes;
        int     gap_min;
        int     burst_max;
        logic   open;
        longint gap_now;
        longint limit;

        // Interval of k + 1 cycles ending now, k = 0 being this cycle alone. The cycle before an
        // interval in force is always out of reset.
        passes = int'(counted[s][r]);
        gap_min = int'(gap);
        burst_max = (burst_q > int'(burst)) ? burst_q : int'(burst);
        open = rst_n && in_force;
        window_wrong[s][r] = open && passes > burst_max;
        for (int k = 1; k < HISTORY; k++) begin
          open = open && valid_hist[k-1];
          if (open) begin
            passes += int'(pass_hist[s][r][k-1]);
            if (gap_hist[k-1] < gap_min) gap_min = gap_hist[k-1];
            if (burst_hist[k-1] > burst_max) burst_max = burst_hist[k-1];
            if (burst_hist[k] > burst_max) burst_max = burst_hist[k];
            window_wrong[s][r] |= passes > burst_max && (passes - burst_max - 1) * gap_min >= k;
          end
        end

        // Running count, restarted with the settings
        gap_now = longint'(gap);
        limit = gap_now * (longint'(burst) + 1) - 1;
        if (!(rst_n && in_force) || !live_q || int'(burst) != burst_q) running_next[s][r] = 0;
        else if (!steady) running_next[s][r] = gap_now * longint'(counted[s][r]);
        else begin
          running_next[s][r] = gap_now * longint'(counted[s][r]) +
              ((running[s][r] > 0) ? running[s][r] - 1 : 0);
        end
        running_wrong[s][r] = rst_n && in_force && running_next[s][r] > limit;
      end
    end
  end

  // ASSERTIONS
  a_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !reset_wrong)
  else begin
    failures++;
    $error("steering state not at its reset values in the first cycle after reset");
  end

  a_ramp :
  assert property (@(posedge clk) disable iff (!rst_n) !ramp_wrong)
  else begin
    failures++;
    $error("settings in force M %0b H %0d G %0d, the ramp gives %0b %0d %0d", in_force,
           hot_level, gap, expect_mode, expect_hot, expect_gap);
  end

  a_release_at_one :
  assert property (@(posedge clk) disable iff (!rst_n) !release_wrong)
  else begin
    failures++;
    $error("steering left force from a gap of %0d", gap_q);
  end

  a_gap_halving :
  assert property (@(posedge clk) disable iff (!rst_n) !halving_wrong)
  else begin
    failures++;
    $error("gap in force fell from %0d to %0d in force", gap_q, gap);
  end

  a_refill_timer :
  assert property (@(posedge clk) disable iff (!rst_n) !timer_wrong)
  else begin
    failures++;
    $error("refill timer %0d, expected %0d", count, shadow_count);
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      a_bucket_step :
      assert property (@(posedge clk) disable iff (!rst_n) !step_wrong[s][r])
      else begin
        failures++;
        $error("rank %0d.%0d bucket %0d, the update gives %0d", s, r, token_of(tokens[s][r]),
               tokens_q[s][r] + int'(refill_q) - int'(hot_pass_q[s][r]));
      end

      a_bucket_cap :
      assert property (@(posedge clk) disable iff (!rst_n) !cap_wrong[s][r])
      else begin
        failures++;
        $error("rank %0d.%0d bucket %0d above RH_BURST %0d", s, r, token_of(tokens[s][r]),
               burst_q);
      end

      a_bucket_floor :
      assert property (@(posedge clk) disable iff (!rst_n) !floor_wrong[s][r])
      else begin
        failures++;
        $error("rank %0d.%0d bucket %0d below its floor after a charge", s, r,
               token_of(tokens[s][r]));
      end

      a_dropped :
      assert property (@(posedge clk) disable iff (!rst_n) !dropped_wrong[s][r])
      else begin
        failures++;
        $error("rank %0d.%0d dropped is %0b", s, r, dropped[s][r]);
      end

      a_permit :
      assert property (@(posedge clk) disable iff (!rst_n) !permit_wrong[s][r])
      else begin
        failures++;
        $error("rank %0d.%0d permit %0b with M %0b and bucket %0d", s, r, permit[s][r], in_force,
               token_of(tokens[s][r]));
      end

      a_bound_window :
      assert property (@(posedge clk) disable iff (!rst_n) !window_wrong[s][r])
      else begin
        failures++;
        bound_failures++;
        $error("rank %0d.%0d hot-activate bound exceeded in an interval of at most %0d cycles", s,
               r, HISTORY);
      end

      a_bound_running :
      assert property (@(posedge clk) disable iff (!rst_n) !running_wrong[s][r])
      else begin
        failures++;
        bound_failures++;
        $error("rank %0d.%0d hot-activate bound exceeded at a steady gap %0d and RH_BURST %0d", s,
               r, gap, burst);
      end
    end
  end

endmodule
