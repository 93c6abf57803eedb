// The sum over the current units and the token, and its bound from their shares.
module tq_formal_pool_sum
  import tq_pkg::*;
#(
    parameter int unsigned NUM_UNITS = 3,
    parameter int unsigned SUM_W     = ELIMIT_W + 2
) (
    input  logic        [NUM_UNITS-1:0] current,
    input  logic signed [    SUM_W-1:0] excess     [NUM_UNITS],  // E - PWR_LIMIT
    input  logic signed [    SUM_W-1:0] share      [NUM_UNITS],
    input  logic signed [    SUM_W-1:0] token_share,
    input  logic        [   POOL_W-1:0] free,
    output logic signed [    SUM_W-1:0] current_sum
);

  localparam logic signed [SUM_W-1:0] LOW = -$signed(SUM_W'(2 ** MW_W - 1));
  localparam logic signed [SUM_W-1:0] HIGH = $signed(SUM_W'(POOL_MAX));
  localparam logic signed [SUM_W-1:0] TOKEN_MAX = $signed(SUM_W'(NUM_UNITS * (2 ** MW_W - 1)));

  // Proved alone for every value of the inputs, then taken as given by the proof of the ring
  logic signed [SUM_W-1:0] share_sum;
  logic                    bounded;

  always_comb begin
    share_sum   = token_share;
    current_sum = $signed(SUM_W'(free));
    bounded     = $signed(SUM_W'(free)) <= token_share && token_share <= TOKEN_MAX;
    for (int u = 0; u < NUM_UNITS; u++) begin
      share_sum += share[u];
      if (current[u]) current_sum += excess[u];
      bounded &= share[u] >= LOW && share[u] <= HIGH && excess[u] >= LOW && excess[u] <= HIGH;
      bounded &= current[u] ? excess[u] <= share[u] : share[u] == '0;
    end

    if (bounded && share_sum <= 0) assert (current_sum <= 0);
  end

endmodule
