// Pipelined shift-and-add graph that multiplies one sample by every filter coefficient.
module tq_fir_graph
  import tq_fir_coef_pkg::*;
#(
    parameter int unsigned X_W = 17,
    parameter int unsigned PROD_W = 28,
    parameter int unsigned TAG_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic             in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [  X_W-1:0] in_x,      // two's complement

    output logic                                out_valid,
    output logic [       TAG_W-1:0]             out_tag,
    output logic [         X_W-1:0]             out_x,      // the input, level with its products
    output logic [FIR_DISTINCT-1:0][PROD_W-1:0] product     // in FIR_COEF order, two's complement
);

  localparam int unsigned P6 = 0;
  localparam int unsigned P17 = 1;
  localparam int unsigned P49 = 2;
  localparam int unsigned P100 = 3;
  localparam int unsigned P152 = 4;
  localparam int unsigned P188 = 5;

  // The adders below are written for these constants, so a changed table must stop the build
  if (FIR_COEF[P6] != 6 || FIR_COEF[P17] != 17 || FIR_COEF[P49] != 49 || FIR_COEF[P100] != 100 ||
      FIR_COEF[P152] != 152 || FIR_COEF[P188] != 188) begin : g_table_check
    $fatal(1, "tq_fir_graph is hand-written for another coefficient table");
  end

  logic signed [PROD_W-1:0] x;
  assign x = PROD_W'($signed(in_x));

  // DEPTH 1
  logic                     valid1_q;
  logic        [ TAG_W-1:0] tag1_q;
  logic signed [PROD_W-1:0] x1_q;
  logic signed [PROD_W-1:0] x3_q;
  logic signed [PROD_W-1:0] x17_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid1_q <= 1'b0;
    else valid1_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    tag1_q <= in_tag;
    x1_q   <= x;
    x3_q   <= x + (x <<< 1);
    x17_q  <= x + (x <<< 4);
  end

  // DEPTH 2
  // 6x and 17x are ready at depth 1 and only registered here, so every product leaves together.
  logic valid2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid2_q <= 1'b0;
    else valid2_q <= valid1_q;
  end

  always_ff @(posedge clk) begin
    out_tag       <= tag1_q;
    out_x         <= x1_q[X_W-1:0];
    product[P6]   <= x3_q <<< 1;
    product[P17]  <= x17_q;
    product[P49]  <= (x3_q <<< 4) + x1_q;
    product[P100] <= (x3_q <<< 5) + (x1_q <<< 2);
    product[P152] <= (x3_q <<< 3) + (x1_q <<< 7);
    product[P188] <= (x3_q <<< 6) - (x1_q <<< 2);
  end

  assign out_valid = valid2_q;

endmodule
