interface tq_ring_if (
  input logic clk
);
  import tq_pkg::*;

  // TOWARD THE DUT
  logic              in_valid;
  logic [FLIT_W-1:0] in_data;

  // FROM THE DUT
  logic              out_valid;
  logic [FLIT_W-1:0] out_data;
endinterface
