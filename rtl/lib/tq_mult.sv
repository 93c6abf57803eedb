// Unsigned multiplier in two pipeline stages, shared by the units that scale once per period.
module tq_mult #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16,
    parameter int unsigned TAG_W = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic [      A_W-1:0] a,
    input  logic [      B_W-1:0] b,
    input  logic [    TAG_W-1:0] in_tag,
    output logic                 out_valid,
    output logic [A_W+B_W-1:0]   product,
    output logic [    TAG_W-1:0] out_tag
);

  localparam int unsigned B_LO_W = B_W / 2;
  localparam int unsigned B_HI_W = B_W - B_LO_W;
  localparam int unsigned P_W = A_W + B_W;

  // STAGE 1: two partial products on the halves of b
  logic [A_W+B_LO_W-1:0] part_lo_q;
  logic [A_W+B_HI_W-1:0] part_hi_q;
  logic [     TAG_W-1:0] tag_q;
  logic                  valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= 1'b0;
    else valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      part_lo_q <= (A_W + B_LO_W)'(a) * (A_W + B_LO_W)'(b[B_LO_W-1:0]);
      part_hi_q <= (A_W + B_HI_W)'(a) * (A_W + B_HI_W)'(b[B_W-1:B_LO_W]);
      tag_q     <= in_tag;
    end
  end

  // STAGE 2: sum of the partial products
  logic [P_W-1:0] product_q;
  logic [TAG_W-1:0] out_tag_q;
  logic           out_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else out_valid_q <= valid_q;
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      product_q <= P_W'(part_lo_q) + (P_W'(part_hi_q) << B_LO_W);
      out_tag_q <= tag_q;
    end
  end

  assign out_valid = out_valid_q;
  assign product   = product_q;
  assign out_tag   = out_tag_q;

endmodule
