interface tq_ring_ctl_if (
  input logic clk
);
  logic [11:0]        rst_n;
  logic [11:0]        in_valid;  // flits the hops deliver
  logic [31:0]        in_data [12];
  logic [11:0]        bypass;  // the hop into the unit has no register stage
  int                 upstream [12];
  logic               armed;  // the sum is checked
  logic signed [31:0] sum_e;  // effective limits of the model
  logic signed [31:0] sum_f;  // free budget of every token in flight
  logic signed [31:0] sum_base;
  logic signed [31:0] allowance;  // the stated excess after a reset of a short instance
  int                 sva_errors;
endinterface
