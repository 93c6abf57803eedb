// Bound checks of the power loop: limits, ramps, emergency clamp, budget, refill, mean and multiplier.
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
    input logic      [       MW_W-1:0]                                   est_cmd_mw,
    input logic      [       MW_W-1:0]                                   budget,
    input logic                                                          in_force,
    input logic      [  EREFILL_W-1:0]                                   refill,
    input logic                                                          update,
    input logic      [   BUDGET_W-1:0]                                   request,
    input logic      [   BUDGET_W-1:0]                                   applied,
    input logic                                                          entry,
    input logic                                                          mean_usable,
    input logic      [       MW_W-1:0]                                   mean_mw,
    input logic                                                          pi_valid,
    input logic                                                          mean_valid,
    input logic                                                          conv_valid,
    input logic                                                          mult_valid,
    input logic      [   MULT_A_W-1:0]                                   mult_a,
    input logic      [   MULT_B_W-1:0]                                   mult_b,
    input mult_tag_e                                                     mult_tag,
    input logic                                                          product_valid,
    input logic      [     PROD_W-1:0]                                   product,
    input mult_tag_e                                                     product_tag,
    input logic      [       MW_W-1:0]                                   pool_limit,
    input logic                                                          pool_rejoin,
    input logic      [       MW_W-1:0]                                   meas_mw,
    input logic                                                          meas_valid,
    input logic                                                          meas_bound,
    input logic      [       MW_W-1:0]                                   setpoint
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

  // CONTROLLER OUTPUT RANGE
  // A step is judged only when no commit or source switch fell inside it.
  logic [ QUIET_W-1:0] quiet;
  logic                power_on;
  logic                checked_update;
  logic [BUDGET_W-1:0] floor_budget;
  logic [BUDGET_W-1:0] ceil_budget;

  always_ff @(posedge clk) begin
    if (!rst_n || commit || src_switch) quiet <= '0;
    else if (quiet != '1) quiet <= quiet + 1'b1;
  end

  assign power_on = cfg.mode[MODE_PWRCAP];
  assign checked_update = update && power_on && pwr_src != SRC_NONE &&
                          quiet > QUIET_W'(STEP_CYCLES);
  assign floor_budget = {cfg.budget_min, GUARD_W'(0)};
  assign ceil_budget = {cfg.budget_max, GUARD_W'(0)};

  a_request_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_update |-> (request >= floor_budget && request <= ceil_budget))
  else begin
    failures++;
    $error("controller output %0h outside BUDGET_MIN to BUDGET_MAX", request);
  end

  // APPLIED BUDGET
  logic [BUDGET_W-1:0] entry_budget;
  logic [BUDGET_W-1:0] step_budget;

  always_comb begin
    logic [MW_W-1:0] entry_mw;
    if (est_cmd_mw < cfg.budget_min) entry_mw = cfg.budget_min;
    else if (est_cmd_mw > cfg.budget_max) entry_mw = cfg.budget_max;
    else entry_mw = est_cmd_mw;
    entry_budget = {entry_mw, GUARD_W'(0)};
    step_budget  = BUDGET_W'({cfg.budget_step, GUARD_W'(0)});
  end

  a_budget_full :
  assert property (@(posedge clk) disable iff (!rst_n) applied <= BUDGET_FULL)
  else begin
    failures++;
    $error("applied budget %0h above full scale", applied);
  end

  a_budget_output :
  assert property (@(posedge clk) disable iff (!rst_n) budget == applied[BUDGET_W-1:GUARD_W])
  else begin
    failures++;
    $error("budget output %0h is not the applied budget %0h", budget, applied);
  end

  a_budget_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (high_count != '0 && $past(
      entry
  )) |-> applied == (($past(
      entry_budget
  ) < $past(
      applied
  )) ? $past(
      entry_budget
  ) : $past(
      applied
  )))
  else begin
    failures++;
    $error("applied budget %0h after entry is not the lower of %0h and the command estimate",
           applied, $past(applied));
  end

  a_budget_rise :
  assert property (@(posedge clk) disable iff (!rst_n) (high_count != '0 && applied > $past(
      applied
  )) |-> ($past(
      bucket_end
  ) && !$past(
      entry
  ) && applied - $past(
      applied
  ) <= $past(
      step_budget
  ) && applied <= $past(
      request
  )))
  else begin
    failures++;
    $error(
        "applied budget rose from %0h to %0h outside a bucket end, past BUDGET_STEP or the request",
        $past(applied), applied);
  end

  a_budget_fall :
  assert property (@(posedge clk) disable iff (!rst_n) (high_count != '0 && applied < $past(
      applied
  )) |-> ($past(
      entry
  ) || applied == $past(
      request
  )))
  else begin
    failures++;
    $error("applied budget fell from %0h to %0h, not to the request", $past(applied), applied);
  end

  // REFILL CONVERSION
  // The checker remembers the budget of the last conversion on its own.
  logic [BUDGET_W-1:0] converted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) converted_q <= BUDGET_FULL;
    else if (conv_valid) converted_q <= applied;
  end

  a_conv_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    conv_valid == (applied != converted_q && !pi_valid && !mean_valid))
  else begin
    failures++;
    $error("refill conversion issue %0b with budget %0h, last converted %0h", conv_valid, applied,
           converted_q);
  end

  a_refill_value :
  assert property (@(posedge clk) disable iff (!rst_n) high_count == '1 |-> refill == ($past(
      conv_valid, 3
  ) ? refill_of(
      $past(applied, 3)
  ) : $past(
      refill
  )))
  else begin
    failures++;
    $error("refill %0d is not the conversion of the last converted budget", refill);
  end

  a_refill_reset :
  assert property (@(posedge clk) disable iff (!rst_n) high_count == '0 |-> refill == REFILL_FULL)
  else begin
    failures++;
    $error("refill %0d after reset is not the full-scale conversion", refill);
  end

  function automatic logic [EREFILL_W-1:0] refill_of(logic [BUDGET_W-1:0] value);
    logic [63:0] converted;
    converted = (64'(value) * 64'(REFILL_FACTOR)) >> REFILL_SHIFT;
    return (converted > 64'((1 << EREFILL_W) - 1)) ? '1 : EREFILL_W'(converted);
  endfunction

  // IN FORCE
  logic [EREFILL_W-1:0] peak;

  always_comb begin
    peak = EREFILL_W'(64 * int'(heaviest_weight(cfg.ew_act, cfg.ew_rd, cfg.ew_wr)));
    if (peak > REFILL_FULL) peak = REFILL_FULL;
  end

  a_in_force :
  assert property (@(posedge clk) disable iff (!rst_n) high_count != '0 |-> in_force == ($past(
      power_on
  ) || ($past(
      in_force
  ) && $past(
      refill
  ) < $past(
      peak
  ))))
  else begin
    failures++;
    $error("credit in force %0b against MODE, the refill %0d and the peak", in_force, $past(
                                                                                          refill));
  end

  a_in_force_reset :
  assert property (@(posedge clk) disable iff (!rst_n) high_count == '0 |-> !in_force)
  else begin
    failures++;
    $error("credit in force in the first cycle after reset");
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
    (32'(pi_valid) + 32'(mean_valid) + 32'(conv_valid) <= 1) &&
      mult_valid == (pi_valid || mean_valid || conv_valid))
  else begin
    failures++;
    $error("two of the gain passes, the mean passes and the refill conversion issue together");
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

  // POOL MEASUREMENT AND SETPOINT
  // The measurement changes only at the end of a step, two cycles ahead of its update pulse.
  a_meas_step_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    (high_count == '1 && ($changed(meas_mw) || $changed(meas_bound) || $rose(meas_valid))) |=>
      (update || !$past(power_on)))
  else begin
    failures++;
    $error("pool measurement changed outside the last cycle of a step");
  end

  a_meas_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    (high_count != '0 && !$past(power_on)) |-> !meas_valid)
  else begin
    failures++;
    $error("pool measurement valid after a cycle with the power cap off");
  end

  // In a rejoin, and in the cycle it falls, the setpoint takes the limit
  a_setpoint_rejoin :
  assert property (@(posedge clk) disable iff (!rst_n)
    (high_count == '1 && ($past(pool_rejoin) || $past(pool_rejoin, 2))) |->
      setpoint == $past(pool_limit))
  else begin
    failures++;
    $error("setpoint %0d did not follow the limit %0d of a rejoin", setpoint, $past(pool_limit));
  end

  a_refill_product :
  assert property (@(posedge clk) disable iff (!rst_n)
    (product_valid && product_tag == TAG_REFILL) |->
      product[PROD_W-1:REFILL_SHIFT+EREFILL_W] == '0)
  else begin
    failures++;
    $error("refill product %0h does not fit the refill", product);
  end

endmodule
