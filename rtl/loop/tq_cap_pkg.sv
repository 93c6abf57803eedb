// Widths and multiplier tags shared by the power loop and the limit combiner.
package tq_cap_pkg;
  import tq_pkg::*;

  // FRACTION WITH GUARD BITS
  localparam int unsigned GUARD_W = 12;  // extra fraction bits of the loop arithmetic
  localparam int unsigned FINE_W = FRAC_W + GUARD_W;
  localparam logic [FINE_W-1:0] FINE_FULL = {{FRAC_W{1'b1}}, {GUARD_W{1'b0}}};

  // PERIOD MEAN
  localparam int unsigned MEAN_SUM_W = 36;  // longest period times the largest sample
  localparam int unsigned RECIP_HALF_W = RECIP_W / 2;

  // SHARED MULTIPLIER
  localparam int unsigned MULT_A_W = 16;  // gain, fraction or half reciprocal
  localparam int unsigned MULT_B_W = MEAN_SUM_W;  // error magnitude, window length or period total
  localparam int unsigned PROD_W = MULT_A_W + MULT_B_W;
  localparam int unsigned SHORT_PROD_W = MULT_A_W + MW_W;  // gain and scale products

  typedef enum logic [2:0] {
    TAG_KP        = 3'd0,
    TAG_KI        = 3'd1,
    TAG_SCALE     = 3'd2,
    TAG_MEAN_LOW  = 3'd3,
    TAG_MEAN_HIGH = 3'd4
  } mult_kind_e;

  // The scale tag carries the fraction it was issued with.
  typedef struct packed {
    mult_kind_e        kind;
    logic [FRAC_W-1:0] frac;
  } mult_tag_t;

  localparam int unsigned TAG_W = $bits(mult_tag_t);

endpackage
