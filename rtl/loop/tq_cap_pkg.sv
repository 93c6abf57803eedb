// Widths and multiplier tags shared by the power loop and the limit combiner.
package tq_cap_pkg;
  import tq_pkg::*;

  // FRACTION WITH GUARD BITS
  localparam int unsigned GUARD_W = 12;  // extra fraction bits of the loop arithmetic
  localparam int unsigned FINE_W = FRAC_W + GUARD_W;
  localparam logic [FINE_W-1:0] FINE_FULL = {{FRAC_W{1'b1}}, {GUARD_W{1'b0}}};

  // SHARED MULTIPLIER
  localparam int unsigned MULT_A_W = 16;  // gain or fraction
  localparam int unsigned MULT_B_W = 16;  // error magnitude or window length
  localparam int unsigned PROD_W = MULT_A_W + MULT_B_W;

  typedef enum logic [1:0] {
    TAG_KP    = 2'd0,
    TAG_KI    = 2'd1,
    TAG_SCALE = 2'd2
  } mult_kind_e;

  // The scale tag carries the fraction it was issued with.
  typedef struct packed {
    mult_kind_e        kind;
    logic [FRAC_W-1:0] frac;
  } mult_tag_t;

  localparam int unsigned TAG_W = $bits(mult_tag_t);

endpackage
