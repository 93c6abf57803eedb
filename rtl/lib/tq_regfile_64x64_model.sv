// Simulation model of the platform's 64 x 64 register-file macro, from the pins of its liberty cell.

// The platform's own Verilog model has a single address, so this model is written from the cell's
// pins and keeps the cell's name. Synthesis reads the liberty view and keeps the cell a black box.
// Where the liberty view is silent we take active-high enables and mask bits, read data that holds
// between reads, and X for a read of the word written at the same edge, so a user that relies on
// that read fails in simulation. The file name differs from the cell to keep it apart from the
// platform's model.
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
