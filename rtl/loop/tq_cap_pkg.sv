// Widths and multiplier tags shared by the parts of the power loop.
package tq_cap_pkg;
  import tq_pkg::*;

  // BUDGET WITH GUARD BITS
  localparam int unsigned GUARD_W = 12;  // extra fraction bits of the loop arithmetic
  localparam int unsigned BUDGET_W = MW_W + GUARD_W;
  localparam logic [BUDGET_W-1:0] BUDGET_FULL = {{MW_W{1'b1}}, {GUARD_W{1'b0}}};

  // REFILL CONVERSION
  // 1 mW is 3.125 pJ per cycle, or 50 in 1/16 pJ, so the refill is A * 25 / 2^11.
  localparam int unsigned REFILL_FACTOR = 25;
  localparam int unsigned REFILL_SHIFT = GUARD_W - 1;
  localparam logic [EREFILL_W-1:0] REFILL_FULL =
      EREFILL_W'((64'(BUDGET_FULL) * REFILL_FACTOR) >> REFILL_SHIFT);

  // PERIOD MEAN AND WITHHOLD COUNTS
  localparam int unsigned MEAN_SUM_W = 36;  // longest period times the largest sample
  localparam int unsigned RECIP_HALF_W = RECIP_W / 2;
  localparam int unsigned HELD_SUM_W = 24;

  // SHARED MULTIPLIER
  localparam int unsigned MULT_A_W = 16;  // gain, refill factor or half reciprocal
  localparam int unsigned MULT_B_W = MEAN_SUM_W;  // error magnitude, budget or period total
  localparam int unsigned PROD_W = MULT_A_W + MULT_B_W;
  localparam int unsigned SHORT_PROD_W = MULT_A_W + MW_W;  // gain products

  typedef enum logic [2:0] {
    TAG_KP        = 3'd0,
    TAG_KI        = 3'd1,
    TAG_REFILL    = 3'd2,
    TAG_MEAN_LOW  = 3'd3,
    TAG_MEAN_HIGH = 3'd4
  } mult_tag_e;

  localparam int unsigned TAG_W = $bits(mult_tag_e);

endpackage
