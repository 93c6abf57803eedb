// Starvation ages of one subchannel, per rank and bank, in epochs.
module tq_gate_starve
  import tq_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                tick,    // an epoch ends this cycle
    input  logic [ NUM_CAND-1:0]                clear,   // activate, read or write passed
    input  logic [ NUM_CAND-1:0]                start,   // outcome THROTTLE
    input  logic [ NUM_CAND-1:0]                offer,   // valid candidate, any outcome
    input  logic [ NUM_CAND-1:0][   RANK_W-1:0] rank,
    input  logic [ NUM_CAND-1:0][NUM_BANKS-1:0] scope,
    output logic [NUM_RANKS-1:0][NUM_BANKS-1:0] expired
);

  localparam int unsigned AGE_EXPIRED = 4;
  localparam int unsigned AGE_W = $clog2(AGE_EXPIRED + 1);

  logic [NUM_RANKS-1:0][NUM_BANKS-1:0][AGE_W-1:0] age;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            cleared;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            started;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            offered_q;  // since the last tick
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            offered;

  // BANKS PASSED, THROTTLED AND OFFERED IN THIS OFFER
  always_comb begin
    cleared = '0;
    started = '0;
    offered = offered_q;
    for (int c = 0; c < NUM_CAND; c++) begin
      if (clear[c]) cleared[rank[c]] |= scope[c];
      if (start[c]) started[rank[c]] |= scope[c];
      if (offer[c]) offered[rank[c]] |= scope[c];
    end
  end

  // AGES
  // A pass and a throttle of one bank in one offer come only from overlapping candidates, which
  // the scheduler never offers. The pass wins. A bank that no candidate covered since the last
  // tick restarts from 0, so an activate the scheduler deferred is not forced on its return.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age       <= '0;
      offered_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (cleared[r][b]) age[r][b] <= '0;
          else if (started[r][b] && age[r][b] == '0) age[r][b] <= AGE_W'(1);
          else if (tick && !offered[r][b]) age[r][b] <= '0;
          else if (tick && age[r][b] != '0 && age[r][b] != AGE_W'(AGE_EXPIRED))
            age[r][b] <= age[r][b] + AGE_W'(1);
        end
      end
      offered_q <= tick ? '0 : offered;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) expired[r][b] = age[r][b] == AGE_W'(AGE_EXPIRED);
    end
  end

endmodule
