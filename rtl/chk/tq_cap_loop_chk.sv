// Bound checks of the power loop: limits, ramps, emergency clamp, fraction, mean and multiplier.
module tq_cap_loop_chk
  import tq_pkg::*;
  import tq_cap_pkg::*;
(
    input logic                                                          clk,
    input logic                                                          rst_n,
    // The checker reads a few fields of the active set.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                                                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                          commit,
    input logic                                                          bucket_end,
    input logic                                                          period_end,
    input logic                                                          emergency,
    input pwr_src_e                                                      pwr_src,
    input logic                                                          src_switch,
    input logic      [       MW_W-1:0]                                   pwr_raw,
    input logic      [  NUM_SUBCH-1:0][  NUM_RANKS-1:0][ACT_LIMIT_W-1:0] rank_act_limit,
    input logic      [  NUM_SUBCH-1:0][ACT_LIMIT_W-1:0]                  subch_act_limit,
    input logic      [ACT_LIMIT_W-1:0]                                   chan_act_limit,
    input logic      [  NUM_SUBCH-1:0][     RATE_W-1:0]                  rd_rate,
    input logic      [  NUM_SUBCH-1:0][     RATE_W-1:0]                  wr_rate,
    input logic      [     FRAC_W-1:0]                                   frac,
    input logic                                                          safe,
    input logic                                                          update,
    input logic      [     FINE_W-1:0]                                   request,
    input logic                                                          mean_usable,
    input logic      [       MW_W-1:0]                                   mean_mw,
    input logic                                                          pi_valid,
    input logic                                                          mean_valid,
    input logic                                                          scale_valid,
    input logic                                                          mult_valid,
    input logic      [   MULT_A_W-1:0]                                   mult_a,
    input logic      [   MULT_B_W-1:0]                                   mult_b,
    input mult_tag_t                                                     mult_tag,
    input logic                                                          product_valid,
    input logic      [     PROD_W-1:0]                                   product,
    input mult_tag_t                                                     product_tag
);

  localparam int unsigned NUM_LIMITS = NUM_RANKS_TOTAL + 3 * NUM_SUBCH + 1;
  localparam int unsigned VALUE_W = ACT_LIMIT_W + 3;
  localparam int unsigned STEP_CYCLES = 8;  // step start to update pulse
  localparam int unsigned QUIET_W = 4;

  // Failures are counted for testbenches that run on past the first one
  int unsigned failures = 0;

  // CYCLES SINCE RESET
  logic [1:0] high_count;

  always_ff @(posedge clk) begin
    if (!rst_n) high_count <= '0;
    else if (high_count != '1) high_count <= high_count + 1'b1;
  end

  // LIMITS WITH THEIR CEILINGS, STEPS AND EMERGENCY VALUES
  logic [NUM_LIMITS-1:0][VALUE_W-1:0] limit;
  logic [NUM_LIMITS-1:0][VALUE_W-1:0] ceiling;
  logic [NUM_LIMITS-1:0][VALUE_W-1:0] step;
  logic [NUM_LIMITS-1:0][VALUE_W-1:0] emer_value;

  always_comb begin
    logic        [VALUE_W-1:0] window;
    int unsigned               i;
    window = VALUE_W'(cfg.bucket_len) * VALUE_W'(NUM_BUCKETS);
    i = 0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        limit[i]      = VALUE_W'(rank_act_limit[s][r]);
        ceiling[i]    = window;
        step[i]       = VALUE_W'(cfg.ramp_act);
        emer_value[i] = VALUE_W'(cfg.emer_act_limit);
        i++;
      end
      limit[i]      = VALUE_W'(subch_act_limit[s]);
      ceiling[i]    = 2 * window;
      step[i]       = VALUE_W'(cfg.ramp_act);
      emer_value[i] = 4 * VALUE_W'(cfg.emer_act_limit);
      i++;
      limit[i]      = VALUE_W'(rd_rate[s]);
      ceiling[i]    = VALUE_W'(RATE_FULL);
      step[i]       = VALUE_W'(cfg.ramp_rate);
      emer_value[i] = VALUE_W'(cfg.emer_rd_rate);
      i++;
      limit[i]      = VALUE_W'(wr_rate[s]);
      ceiling[i]    = VALUE_W'(RATE_FULL);
      step[i]       = VALUE_W'(cfg.ramp_rate);
      emer_value[i] = VALUE_W'(cfg.emer_wr_rate);
      i++;
    end
    limit[i]      = VALUE_W'(chan_act_limit);
    ceiling[i]    = 4 * window;
    step[i]       = VALUE_W'(cfg.ramp_act);
    emer_value[i] = 8 * VALUE_W'(cfg.emer_act_limit);
  end

  for (genvar i = 0; i < NUM_LIMITS; i++) begin : g_limit
    a_limit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      high_count != '0 |-> (limit[i] >= VALUE_W'(1) && limit[i] <= $past(
        ceiling[i]
    )))
    else begin
      failures++;
      $error("limit %0d is %0d, outside 1 to its ceiling", i, limit[i]);
    end

    a_limit_rise :
    assert property (@(posedge clk) disable iff (!rst_n) (high_count != '0 && limit[i] > $past(
        limit[i]
    )) |-> ($past(
        bucket_end
    ) && limit[i] - $past(
        limit[i]
    ) <= $past(
        step[i]
    )))
    else begin
      failures++;
      $error("limit %0d rose from %0d to %0d outside a bucket end or past its step", i,
             $past(limit[i]), limit[i]);
    end

    a_limit_emergency :
    assert property (@(posedge clk) disable iff (!rst_n) (high_count != '0 && $past(
        emergency
    )) |-> limit[i] <= $past(
        emer_value[i]
    ))
    else begin
      failures++;
      $error("limit %0d is %0d, above its emergency value", i, limit[i]);
    end
  end

  // FRACTION RANGE
  // A step is judged only when no commit or source switch fell inside it.
  logic [QUIET_W-1:0] quiet;
  logic               power_on;
  logic               checked_update;
  logic               in_range_q;
  logic [ FINE_W-1:0] floor_fine;
  logic [ FINE_W-1:0] ceil_fine;

  always_ff @(posedge clk) begin
    if (!rst_n || commit || src_switch) quiet <= '0;
    else if (quiet != '1) quiet <= quiet + 1'b1;
  end

  assign power_on = cfg.mode[MODE_PWRCAP];
  assign checked_update = update && power_on && pwr_src != SRC_NONE &&
                          quiet > QUIET_W'(STEP_CYCLES);
  assign floor_fine = {cfg.frac_min, GUARD_W'(0)};
  assign ceil_fine = {cfg.frac_max, GUARD_W'(0)};

  always_ff @(posedge clk) begin
    if (!rst_n || commit || src_switch || !power_on || safe) in_range_q <= 1'b0;
    else if (checked_update) in_range_q <= 1'b1;
  end

  a_request_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_update |-> (request >= floor_fine && request <= ceil_fine))
  else begin
    failures++;
    $error("controller output %0h outside FRAC_MIN to FRAC_MAX", request);
  end

  a_frac_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    (checked_update || (in_range_q && power_on && !safe)) |-> frac <= cfg.frac_max)
  else begin
    failures++;
    $error("applied fraction %0h above FRAC_MAX", frac);
  end

  a_frac_min :
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_range_q && power_on && !safe && !commit) |->
      (frac >= cfg.frac_min || frac >= $past(
      frac
  )))
  else begin
    failures++;
    $error("applied fraction fell to %0h below FRAC_MIN", frac);
  end

  // PERIOD MEAN
  // Each period's length, extremes and commits are kept, and a mean that becomes usable is held
  // against those of the period that just ended.
  logic [PERIOD_W:0] length;
  logic [  MW_W-1:0] low;
  logic [  MW_W-1:0] high;
  logic              committed;
  logic [PERIOD_W:0] ended_length_q;
  logic [  MW_W-1:0] ended_low_q;
  logic [  MW_W-1:0] ended_high_q;
  logic              ended_exact_q;
  logic [PERIOD_W:0] length_q;
  logic [  MW_W-1:0] low_q;
  logic [  MW_W-1:0] high_q;
  logic              committed_q;
  logic              usable_q;

  always_comb begin
    length    = (length_q == '1) ? length_q : length_q + 1'b1;
    low       = (pwr_raw < low_q) ? pwr_raw : low_q;
    high      = (pwr_raw > high_q) ? pwr_raw : high_q;
    committed = committed_q || commit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || period_end) begin
      length_q    <= '0;
      low_q       <= '1;
      high_q      <= '0;
      committed_q <= 1'b0;
    end else begin
      length_q    <= length;
      low_q       <= low;
      high_q      <= high;
      committed_q <= committed;
    end
    if (period_end) begin
      ended_length_q <= length;
      ended_low_q    <= low;
      ended_high_q   <= high;
      ended_exact_q  <= !committed && length == (PERIOD_W + 1)'(cfg.est_period);
    end
    usable_q <= rst_n && mean_usable;
  end

  a_mean_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mean_usable && !usable_q && ended_exact_q) |->
      (mean_mw <= ended_high_q && (MW_W + 1)'(mean_mw) + 17'd16 >= (MW_W + 1)'(ended_low_q)))
  else begin
    failures++;
    $error("period mean %0d outside %0d less 16 to %0d over %0d cycles", mean_mw, ended_low_q,
           ended_high_q, ended_length_q);
  end

  // SHARED MULTIPLIER
  a_one_issuer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(pi_valid) + 32'(mean_valid) + 32'(scale_valid) <= 1) &&
      mult_valid == (pi_valid || mean_valid || scale_valid))
  else begin
    failures++;
    $error("two of the gain passes, the mean passes and the combiner issue together");
  end

  a_mult_latency :
  assert property (@(posedge clk) disable iff (!rst_n) high_count == '1 |-> product_valid == $past(
      mult_valid, 2
  ))
  else begin
    failures++;
    $error("multiplier answer missing or not issued two cycles earlier");
  end

  a_mult_product :
  assert property (@(posedge clk) disable iff (!rst_n)
    (high_count == '1 && product_valid) |->
      (product == PROD_W'($past(
      mult_a, 2
  )) * PROD_W'($past(
      mult_b, 2
  )) && product_tag == $past(
      mult_tag, 2
  )))
  else begin
    failures++;
    $error("multiplier product or tag differs from the issue two cycles earlier");
  end

endmodule
