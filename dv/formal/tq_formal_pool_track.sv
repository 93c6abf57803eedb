// Where the token of the ring is, and which units hold budget from it.
module tq_formal_pool_track
  import tq_pkg::*;
#(
    parameter int unsigned NUM_UNITS = 3,
    parameter int unsigned TRIP      = 12,
    parameter int unsigned ARRIVE_W  = 4
) (
    input logic clk,
    input logic started,

    input logic [NUM_UNITS-1:0] rst_n,
    input logic [NUM_UNITS-1:0] enable,
    input logic [NUM_UNITS-1:0] master,
    input logic [NUM_UNITS-1:0][IDLE_W-1:0] idle,
    input logic [NUM_UNITS-1:0][POOL_W-1:0] borrowed,
    input logic [NUM_UNITS-1:0] rejoin,
    input logic [NUM_UNITS-1:0] first_dropped,
    input logic [NUM_UNITS-1:0] take,
    input logic [NUM_UNITS-1:0] issue,
    input logic [NUM_UNITS-1:0] visiting,
    input logic [NUM_UNITS-1:0] raise,  // E rises by the idle count alone
    input logic signed [ELIMIT_W+1:0] excess[NUM_UNITS],

    input logic                               live,
    input logic [          3:0]               tokens,
    input logic [NUM_UNITS-1:0][ARRIVE_W-1:0] arrive,  // cycles until the token arrives, at most

    output logic [NUM_UNITS-1:0] current
);

  // A unit is current from its take of the token issued last until the next issue
  logic issued;

  assign issued = (issue & rst_n) != '0;

  initial current = '0;

  always_ff @(posedge clk) begin
    if (issued) current <= issue & rst_n;
    else current <= current | (take & rst_n);
  end

  // TOKEN AND LEASES
  // While the token lives every current unit sees it again within a trip. Lent budget returns
  // and rejoin ends by the idle count alone, and both come a round or more after the lease of
  // every current borrower has ended, as does the next issue.
  always_comb begin
    if (!started) assert (current == '0);
    if (started) begin
      assert (tokens <= 1);
      if (live || current != '0) assert ((current & master) != '0);

      for (int u = 0; u < NUM_UNITS; u++) begin
        if (!current[u]) assert (borrowed[u] == '0 && excess[u] <= 0);
        if (current[u]) assert (enable[u]);
        if (visiting[u]) assert (current[u]);
        if (live && current[u]) begin
          assert (32'(idle[u]) + 32'(arrive[u]) <= TRIP - 1);
          assert (!(rejoin[u] && first_dropped[u]));
        end
        for (int v = 0; v < NUM_UNITS; v++) begin
          if (current[u] && current[v] && borrowed[u] != '0)
            assert (32'(idle[v]) <= 32'(idle[u]) + TRIP - 1);
        end
      end

      // the two cases the sum needs, stated without the idle counts
      if (issued) assert (!live && borrowed == '0);
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (current[u] && raise[u] && rst_n[u]) begin
          assert (!live);
          for (int v = 0; v < NUM_UNITS; v++) if (current[v]) assert (borrowed[v] == '0);
        end
      end
    end
  end

endmodule
