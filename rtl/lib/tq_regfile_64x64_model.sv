// Simulation model of the ASAP7 platform's 64 x 64 register-file macro, written from the pins of
// its liberty cell (platforms/asap7/lib/NLDM/fakeregfile_64x64.lib): a write port on wclk with a
// bit write mask and a read port on rclk with registered read data. The platform's own Verilog
// model has a single address and does not match the cell. The module takes the cell's name and
// pins, so the synthesis flows, which read the liberty view, keep it as a black box
// (syn/synth.tcl and the stock flow name it with --blackboxed-module) and only simulation uses
// this body.
//
// Where the liberty view says nothing, the model assumes:
// - the enables and the mask bits are active high, and a mask bit of 1 writes its data bit;
// - rdata_out changes only at a rising rclk with ren_in high, and holds its word otherwise;
// - with both clocks on one clock, a read of the word written at the same edge is undefined and
//   returns X, so a user that relies on it fails in simulation.
//
// The file is not named after the cell, so it is not taken for the platform's own model.
/* verilator lint_off DECLFILENAME */
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && waddr_in == raddr_in) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
/* verilator lint_on DECLFILENAME */
