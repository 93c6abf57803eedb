// Free-running clock of a unit testbench, low at time zero.
module tq_tb_clock #(
    parameter real HALF_PERIOD = 5  // in the default time unit
) (
    output logic clk
);

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

endmodule
