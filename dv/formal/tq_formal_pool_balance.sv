// Balance of the shares of the pool proof, and the token's share against its free budget.
module tq_formal_pool_balance
  import tq_pkg::*;
#(
    parameter int unsigned NUM_UNITS = 3,
    parameter int unsigned SUM_W     = ELIMIT_W + 2
) (
    input logic                     started,
    input logic signed [ SUM_W-1:0] share      [NUM_UNITS],
    input logic signed [ SUM_W-1:0] token_share,
    input logic        [POOL_W-1:0] free
);

  localparam logic signed [SUM_W-1:0] TOKEN_MAX = $signed(SUM_W'(NUM_UNITS * (2 ** MW_W - 1)));

  logic signed [SUM_W-1:0] share_sum;

  always_comb begin
    share_sum = token_share;
    for (int u = 0; u < NUM_UNITS; u++) share_sum += share[u];

    if (!started) assert (token_share == '0);
    if (started) begin
      assert (share_sum <= 0);
      assert ($signed(SUM_W'(free)) <= token_share && token_share <= TOKEN_MAX);
    end
  end

endmodule
