// Bound checks of tq_energy_credit: credit update, permit, energy bound and withhold counts.
module tq_energy_credit_chk
  import tq_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input issue_t      [NUM_SUBCH-1:0][NUM_PASS-1:0] lane,
    input logic        [NUM_SUBCH-1:0][NUM_CAND-1:0] credit_out,
    input logic        [NUM_SUBCH-1:0][NUM_CAND-1:0] other_out,
    input logic        [ WEIGHT_W-1:0]               ew_act,
    input logic        [ WEIGHT_W-1:0]               ew_rd,
    input logic        [ WEIGHT_W-1:0]               ew_wr,
    input logic        [ WEIGHT_W-1:0]               ew_ref_ab,
    input logic        [ WEIGHT_W-1:0]               ew_ref_sb,
    input logic        [ EDEPTH_W-1:0]               depth,
    input logic                                      in_force,
    input logic        [EREFILL_W-1:0]               refill,
    input logic                                      permit,
    input logic signed [ECREDIT_W-1:0]               level,
    input logic        [  EHELD_W-1:0]               credit_held
);

  // Failures are counted for testbenches that run on past the first one. A credit at its
  // saturation value is legal and no failure: the cycles at it are counted apart, and reported
  // with the interval checks at the end of the run.
  int unsigned failures = 0;
  int unsigned saturations;  // 2-state, 0 from the start
  longint unsigned bound_checks;  // cycles whose intervals a_bound checked

  localparam longint SATURATED = -(longint'(1) << (ECREDIT_W - 1));
  localparam longint UNIT = longint'(1) << EFRAC_W;  // 1 pJ

  // The larger of the depth and 256 cycles of the refill, below the credit's top value
  function automatic longint cap_of(input longint depth_pj, input longint refill_value);
    longint bank;
    bank = refill_value * 256;
    if (bank > -SATURATED - 1) bank = -SATURATED - 1;
    return bank > depth_pj * UNIT ? bank : depth_pj * UNIT;
  endfunction

  function automatic longint weight_of(input cmd_class_e cls);
    return longint'(command_weight(cls, ew_act, ew_rd, ew_wr, ew_ref_ab, ew_ref_sb));
  endfunction

  // ENERGY OF THE CYCLE'S PASSES
  longint energy;
  int     credit_count;  // leave-outs that only the credit refused

  always_comb begin
    energy = 0;
    credit_count = 0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        if (lane[s][l].valid) energy += weight_of(lane[s][l].cls);
      end
      for (int c = 0; c < NUM_CAND; c++) credit_count += int'(credit_out[s][c] && !other_out[s][c]);
    end
  end

  // STATE OF THE LAST CYCLES
  // The charge of a cycle enters the update of the next one, so it is kept one cycle here too.
  logic   live_q;  // the cycle before was out of reset
  logic   in_force_q;
  longint energy_q;  // passes of the cycle before, pJ
  longint charge_q;  // passes two cycles before, pJ
  longint refill_q;
  longint cap_q;
  longint level_q;
  int     credit_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q   <= 1'b0;
      energy_q <= 0;
      charge_q <= 0;
    end else begin
      live_q   <= 1'b1;
      energy_q <= energy;
      charge_q <= energy_q;
    end
    in_force_q     <= in_force;
    refill_q       <= longint'(refill);
    cap_q          <= cap_of(longint'(depth), longint'(refill));
    level_q        <= longint'(level);
    credit_count_q <= credit_count;
  end

  // ENERGY BOUND OVER EVERY INTERVAL
  // Take an interval of cycles a to b with the credit in force from a to b - 1, and v its last
  // cycle with the permit 1. The passes of cycles a to v - 2 that met the permit 1 take at most
  // K(a - 1) plus the refills of cycles a to v - 1, and cycles v - 1 and v hold at most eight
  // passes of a throttled class outside the urgent, forced and minimum-share ones, which gives the
  // bound of the specification. This holds at the saturation value too: its floor acts only while
  // the credit is far below zero, more than two cycles of the heaviest charge, so the permit was 0
  // in the cycle of every pass whose charge it drops. So every interval is checked, in each cycle
  // v with the permit 1, against the least key of its possible starts. G sums 16 times the energy
  // of the passes met by the permit 1, H the refills, and the key of start a is
  // G(a - 1) - H(a - 1) + K(a - 1). Both sums restart at reset.
  logic   in_force_now;  // in force and out of reset: the update follows the credit formula
  longint open_energy;  // 1/16 pJ
  longint g_now, h_now, key_now;
  longint g_q, g_q2, h_q;  // G of the cycle before and the one before it, H of the cycle before
  longint key_q1, key_q2, key_q3;  // keys of the last three cycles
  logic in_force_q1, in_force_q2;
  longint least_q;  // least key of the starts of an interval that ends in the cycle before
  logic   least_valid_q;
  longint least;
  logic   least_valid;
  longint bound_excess;
  logic   bound_wrong;

  always_comb begin
    in_force_now = rst_n && in_force;
    open_energy = (rst_n && permit) ? UNIT * energy : 0;
    g_now = rst_n ? g_q + open_energy : 0;
    h_now = rst_n ? h_q + longint'(refill) : 0;
    key_now = g_now - h_now + cap_of(longint'(depth), longint'(refill));
    // Starts a up to v - 2, each with the credit in force from a to v - 1
    least = least_q;
    least_valid = least_valid_q;
    if (in_force_q2 && (!least_valid || key_q3 < least)) begin
      least = key_q3;
      least_valid = 1'b1;
    end
    if (!in_force_q1) least_valid = 1'b0;
    bound_excess = g_q2 - h_q - least;
    bound_wrong  = rst_n && permit && least_valid && bound_excess > 0;
  end

  always_ff @(posedge clk) begin
    g_q <= g_now;
    g_q2 <= g_q;
    h_q <= h_now;
    key_q1 <= key_now;
    key_q2 <= key_q1;
    key_q3 <= key_q2;
    in_force_q1 <= in_force_now;
    in_force_q2 <= in_force_q1;
    least_q <= least;
    least_valid_q <= rst_n && least_valid;
    if (rst_n && permit && least_valid) bound_checks <= bound_checks + 1;
  end

  // EXPECTED VALUES
  longint expected;
  logic   update_wrong;
  logic   out_of_force_wrong;
  logic   cap_wrong;
  logic   permit_wrong;
  logic   saturated;
  logic   counts_wrong;
  logic   reset_wrong;

  always_comb begin
    expected = level_q + refill_q - UNIT * charge_q;
    if (expected < SATURATED) expected = SATURATED;
    if (expected > cap_q) expected = cap_q;
    if (!in_force_q) expected = 0;

    update_wrong = live_q && longint'(level) != expected;
    out_of_force_wrong = live_q && !in_force_q && level != '0;
    cap_wrong = live_q && in_force_q && longint'(level) > cap_q;
    permit_wrong = live_q && permit != (!in_force_q || level >= 0);
    saturated = live_q && longint'(level) == SATURATED;
    counts_wrong = live_q && int'(credit_held) != credit_count_q;
    reset_wrong = !live_q && (level != '0 || permit || credit_held != '0);
  end

  // ASSERTIONS
  a_update :
  assert property (@(posedge clk) disable iff (!rst_n) !update_wrong)
  else begin
    failures++;
    $error("energy credit %0d, expected %0d from the update", level, expected);
  end

  a_zero_out_of_force :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_force_wrong)
  else begin
    failures++;
    $error("energy credit %0d after a cycle not in force", level);
  end

  a_cap :
  assert property (@(posedge clk) disable iff (!rst_n) !cap_wrong)
  else begin
    failures++;
    $error("energy credit %0d above its cap %0d", level, cap_q);
  end

  // The saturation value is legal, so a cycle at it is counted, not failed
  always_ff @(posedge clk) begin
    if (rst_n && saturated) saturations <= saturations + 1;
  end

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !bound_wrong)
  else begin
    failures++;
    $error("energy bound: passes through the permit 1 exceed the cap and the refills by %0d/16 pJ",
           bound_excess);
  end

  a_permit :
  assert property (@(posedge clk) disable iff (!rst_n) !permit_wrong)
  else begin
    failures++;
    $error("energy permit %0b does not follow the credit %0d", permit, level);
  end

  a_held_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !counts_wrong)
  else begin
    failures++;
    $error("withhold count %0d, expected %0d", credit_held, credit_count_q);
  end

  a_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !reset_wrong)
  else begin
    failures++;
    $error("energy credit state not at its reset values in the first cycle after reset");
  end

  final
    $display(
        "SUMMARY %m saturated_cycles=%0d bound_checks=%0d failures=%0d",
        saturations,
        bound_checks,
        failures
    );

endmodule
