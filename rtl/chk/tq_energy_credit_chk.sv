// Bound checks of tq_energy_credit on the credit update, its permit and the withhold counts.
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

  // Failures are counted for testbenches that run on past the first one. Saturation counts its
  // own, so a testbench that drives the credit to its limit can tell the flags apart.
  int unsigned failures = 0;
  int unsigned saturations = 0;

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

  // A saturated credit has lost charges, so the energy bound no longer holds
  a_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) !saturated)
  else begin
    failures++;
    saturations++;
    $error("energy credit reached its saturation value");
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

endmodule
