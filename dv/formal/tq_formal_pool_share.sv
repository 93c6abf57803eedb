// Shares of the budget out of the pool, held by the current units and the token.
module tq_formal_pool_share
  import tq_pkg::*;
#(
    parameter int unsigned NUM_UNITS = 3,
    parameter int unsigned SUM_W     = ELIMIT_W + 2
) (
    input logic                                    clk,
    input logic                                    started,
    input logic        [NUM_UNITS-1:0]             rst_n,
    input logic        [NUM_UNITS-1:0]             current,
    input logic        [NUM_UNITS-1:0][POOL_W-1:0] borrowed,
    input logic                                    live,
    input logic                                    issued,
    input logic        [NUM_UNITS-1:0]             write,
    input logic signed [    SUM_W-1:0]             excess     [NUM_UNITS],
    input logic signed [    SUM_W-1:0]             excess_next[NUM_UNITS],

    output logic signed [SUM_W-1:0] share      [NUM_UNITS],
    output logic signed [SUM_W-1:0] token_share
);

  localparam logic signed [SUM_W-1:0] SHARE_MIN = -$signed(SUM_W'(2 ** MW_W - 1));
  localparam logic signed [SUM_W-1:0] SHARE_MAX = $signed(SUM_W'(POOL_MAX));

  // A visit sets the unit's share to its new E - PWR_LIMIT and gives the difference to the
  // token, so the sum of the shares stays as it was. With no token and no current borrower
  // every current E is at or below PWR_LIMIT, and the shares start again from 0, as they do
  // at an issue.
  logic quiet;

  initial begin
    for (int u = 0; u < NUM_UNITS; u++) share[u] = '0;
    token_share = '0;
  end

  always_comb begin
    quiet = !live;
    for (int u = 0; u < NUM_UNITS; u++) if (current[u] && borrowed[u] != '0) quiet = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (issued || quiet) begin
      for (int u = 0; u < NUM_UNITS; u++) share[u] <= '0;
      token_share <= '0;
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (write[u] && rst_n[u]) begin
          share[u]    <= excess_next[u];
          token_share <= token_share + share[u] - excess_next[u];
        end
      end
    end
  end

  // Each current unit's share covers its E - PWR_LIMIT, and every other share is 0
  always_comb begin
    if (!started) begin
      for (int u = 0; u < NUM_UNITS; u++) assert (share[u] == '0);
    end
    if (started) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (current[u])
          assert (excess[u] <= share[u]);
          else assert (share[u] == '0);
        assert (share[u] >= SHARE_MIN && share[u] <= SHARE_MAX);
      end
    end
  end

endmodule
