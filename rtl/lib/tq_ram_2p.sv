// Two-port RAM, one read and one write port on one clock, with registered read data.
module tq_ram_2p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,  // below DEPTH
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,  // below DEPTH
    output logic [ WIDTH-1:0] rdata   // valid the cycle after re, held until the next read
);

  // The 64 x 64 size is the register-file macro, every other size is built from flops. A read of
  // the word written in the same cycle returns the old word from flops and X from the macro's
  // model, so users must not depend on it.
  if (DEPTH == 64 && WIDTH == 64) begin : g_macro
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ({WIDTH{1'b1}})
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
