// States of the ring that a bounded run of the pool proof must reach.
module tq_formal_pool_reach #(
    parameter int unsigned NUM_UNITS = 3
) (
    input logic                 clk,
    input logic                 started,
    input logic [NUM_UNITS-1:0] rst_n,
    input logic [NUM_UNITS-1:0] lend,
    input logic [NUM_UNITS-1:0] borrow,
    input logic [NUM_UNITS-1:0] recall,
    input logic [NUM_UNITS-1:0] expiry,
    input logic [NUM_UNITS-1:0] visiting,
    input logic                 lost,
    input logic                 issued
);

  // Each flag stays set once its event has happened. The run asserts that they are never all set
  // and is expected to fail, so its trace shows every event within the depth.
  logic seen_lend = 1'b0;
  logic seen_borrow = 1'b0;
  logic seen_recall = 1'b0;
  logic seen_expiry = 1'b0;
  logic seen_reset_in_visit = 1'b0;
  logic seen_loss = 1'b0;
  logic seen_regen = 1'b0;  // an issue after the loss

  always_ff @(posedge clk) begin
    if (started) begin
      if (lend != '0) seen_lend <= 1'b1;
      if (borrow != '0) seen_borrow <= 1'b1;
      if (recall != '0) seen_recall <= 1'b1;
      if (expiry != '0) seen_expiry <= 1'b1;
      if ((visiting & ~rst_n) != '0) seen_reset_in_visit <= 1'b1;
      if (lost) seen_loss <= 1'b1;
      if (seen_loss && issued) seen_regen <= 1'b1;
    end
  end

  // SEARCH GUIDE
  // After the start a unit is reset only in a visit of a token issued after the loss, which is
  // where the trace needs its reset. With free resets the solver took minutes to find the trace.
  always_comb begin
    if (started) assume (rst_n == '1 || (seen_regen && (~rst_n & ~visiting) == '0));
  end

  always_comb begin
    if (started)
      assert (!(seen_lend && seen_borrow && seen_recall && seen_expiry && seen_reset_in_visit &&
                seen_regen));
  end

endmodule
