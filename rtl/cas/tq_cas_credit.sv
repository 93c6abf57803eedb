// One read or write credit bucket with its permit for the next cycle.
module tq_cas_credit
  import tq_pkg::*;
#(
    parameter int unsigned FRACTION_W = 8,
    parameter int unsigned DEBT_W     = 15,
    parameter int unsigned CREDIT_W   = DEBT_W + FRACTION_W + 1,
    parameter int unsigned CHARGE_W   = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [  RATE_W-1:0] rate,
    input  logic        [ DEPTH_W-1:0] depth,
    input  logic                       keep_debt,  // else the floor is rate - cap
    input  logic        [CHARGE_W-1:0] charge,     // commands passed this cycle, 0..2
    output logic        [ ALLOW_W-1:0] allow,
    output logic signed [CREDIT_W-1:0] credit
);

  localparam int unsigned MAX_CHARGE = NUM_PASS;
  localparam int unsigned SUM_W = CREDIT_W + 1;
  localparam logic signed [SUM_W-1:0] ONE = SUM_W'(1 << FRACTION_W);
  localparam logic signed [SUM_W-1:0] SATURATED = -(SUM_W'(1) << (CREDIT_W - 1));

  // Full at the reset depth of RD_CAP and WR_CAP, whatever depth is applied later
  localparam int unsigned RESET_DEPTH = 64;
  localparam logic signed [CREDIT_W-1:0] RESET_CREDIT = CREDIT_W'(RESET_DEPTH << FRACTION_W);

  logic signed [CREDIT_W-1:0] credit_q;
  logic        [ ALLOW_W-1:0] allow_q;

  // BOUNDS
  logic signed [   SUM_W-1:0] cap;
  logic signed [   SUM_W-1:0] refilled;
  logic signed [   SUM_W-1:0] floor_level;

  assign cap         = signed'(SUM_W'({depth, FRACTION_W'(0)}));
  assign refilled    = SUM_W'(credit_q) + signed'(SUM_W'(rate));
  assign floor_level = keep_debt ? SATURATED : signed'(SUM_W'(rate)) - cap;

  // OUTCOMES
  // With keep_debt set a debt is kept in full, the lower limit only stops a wrap and the checker
  // flags a credit that reaches it. With keep_debt clear at most depth commands of debt are kept.
  logic signed [CREDIT_W-1:0] credit_next[MAX_CHARGE+1];
  logic        [ ALLOW_W-1:0] allow_next [MAX_CHARGE+1];

  always_comb begin
    for (int unsigned k = 0; k <= MAX_CHARGE; k++) begin
      logic signed [SUM_W-1:0] level;
      level = refilled - ONE * signed'(SUM_W'(k));
      if (level < floor_level) level = floor_level;
      if (level > cap) level = cap;
      credit_next[k] = level[CREDIT_W-1:0];
      if (level >= ONE * 2) allow_next[k] = ALLOW_W'(NUM_PASS);
      else if (level >= ONE) allow_next[k] = ALLOW_W'(1);
      else allow_next[k] = '0;
    end
  end

  // STATE
  logic [CHARGE_W-1:0] pick;

  assign pick = (charge > CHARGE_W'(MAX_CHARGE)) ? CHARGE_W'(MAX_CHARGE) : charge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= RESET_CREDIT;
      allow_q  <= '0;
    end else begin
      credit_q <= credit_next[pick];
      allow_q  <= allow_next[pick];
    end
  end

  assign allow  = allow_q;
  assign credit = credit_q;

endmodule
