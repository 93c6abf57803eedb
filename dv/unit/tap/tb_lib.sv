// Self-check of the synchronizer and RAM wrappers against behavioural references.
module tb_lib;
  import tq_tb_pkg::*;

  localparam int unsigned CYCLES = 20000;

  localparam int unsigned SYNC_W = 5;
  localparam logic [SYNC_W-1:0] SYNC_RESET = 5'h15;

  localparam int unsigned RAM1_DEPTH = 24;  // not a power of two
  localparam int unsigned RAM1_WIDTH = 12;
  localparam int unsigned RAM1_ADDR_W = $clog2(RAM1_DEPTH);

  localparam int unsigned RAM2_DEPTH = 64;
  localparam int unsigned RAM2_WIDTH = 40;
  localparam int unsigned RAM2_ADDR_W = $clog2(RAM2_DEPTH);

  logic clk;
  logic rst_n;

  tq_tb_clock u_clock (.clk(clk));

  // SYNCHRONIZERS
  logic [SYNC_W-1:0] sync_d;
  logic [SYNC_W-1:0] sync_q;
  logic              bit_d;
  logic              bit_q;

  tq_sync #(
      .WIDTH      (SYNC_W),
      .RESET_VALUE(SYNC_RESET)
  ) u_sync_bus (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sync_d),
      .q    (sync_q)
  );

  tq_sync u_sync_bit (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (bit_d),
      .q    (bit_q)
  );

  // ONE-PORT RAM
  logic                   ram1_en;
  logic                   ram1_we;
  logic [RAM1_ADDR_W-1:0] ram1_addr;
  logic [ RAM1_WIDTH-1:0] ram1_wdata;
  logic [ RAM1_WIDTH-1:0] ram1_rdata;

  tq_ram_1p #(
      .DEPTH(RAM1_DEPTH),
      .WIDTH(RAM1_WIDTH)
  ) u_ram_1p (
      .clk  (clk),
      .en   (ram1_en),
      .we   (ram1_we),
      .addr (ram1_addr),
      .wdata(ram1_wdata),
      .rdata(ram1_rdata)
  );

  // TWO-PORT RAM
  logic                   ram2_we;
  logic [RAM2_ADDR_W-1:0] ram2_waddr;
  logic [ RAM2_WIDTH-1:0] ram2_wdata;
  logic                   ram2_re;
  logic [RAM2_ADDR_W-1:0] ram2_raddr;
  logic [ RAM2_WIDTH-1:0] ram2_rdata;

  tq_ram_2p #(
      .DEPTH(RAM2_DEPTH),
      .WIDTH(RAM2_WIDTH)
  ) u_ram_2p (
      .clk  (clk),
      .we   (ram2_we),
      .waddr(ram2_waddr),
      .wdata(ram2_wdata),
      .re   (ram2_re),
      .raddr(ram2_raddr),
      .rdata(ram2_rdata)
  );

  // RANDOM NUMBERS
  longint unsigned rng;  // xorshift64 state

  // REFERENCES
  int unsigned                              seed;
  int unsigned                              cycle;
  int unsigned                              checks;
  int unsigned                              mismatches;

  // Inputs of the last two cycles, entry 0 the latest
  logic        [           1:0]             live_hist;
  logic        [           1:0][SYNC_W-1:0] sync_hist;
  logic        [           1:0]             bit_hist;

  logic        [RAM1_WIDTH-1:0]             ram1_model        [RAM1_DEPTH];
  bit                                       ram1_known        [RAM1_DEPTH];
  logic        [RAM1_WIDTH-1:0]             ram1_expect;
  bit                                       ram1_expect_known;

  logic        [RAM2_WIDTH-1:0]             ram2_model        [RAM2_DEPTH];
  bit                                       ram2_known        [RAM2_DEPTH];
  logic        [RAM2_WIDTH-1:0]             ram2_expect;
  bit                                       ram2_expect_known;

  // Coverage
  int unsigned                              sync_resets;
  int unsigned                              ram1_reads;
  int unsigned                              ram1_holds;
  int unsigned                              ram2_reads;
  int unsigned                              ram2_collisions;
  int unsigned                              ram2_holds;

  function automatic void compare(string what, logic [63:0] expected, logic [63:0] seen);
    checks++;
    if (expected !== seen) begin
      if (report(mismatches)) begin
        $display("MISMATCH seed=%0d cycle=%0d %s expected=0x%0h seen=0x%0h", seed, cycle, what,
                 expected, seen);
      end
    end
  endfunction

  // Values the outputs must hold in the cycle that is ending
  function automatic void check_cycle();
    logic [SYNC_W-1:0] sync_expect;
    logic              bit_expect;

    if (cycle >= 2) begin
      sync_expect = &live_hist ? sync_hist[1] : SYNC_RESET;
      bit_expect  = &live_hist ? bit_hist[1] : 1'b0;
      compare("sync bus", 64'(sync_expect), 64'(sync_q));
      compare("sync bit", 64'(bit_expect), 64'(bit_q));
    end
    if (ram1_expect_known) compare("ram_1p rdata", 64'(ram1_expect), 64'(ram1_rdata));
    if (ram2_expect_known) compare("ram_2p rdata", 64'(ram2_expect), 64'(ram2_rdata));
  endfunction

  // STIMULUS
  // Drive one cycle; fill_address >= 0 writes that address in both RAMs
  task automatic step(logic live, int fill_address);
    @(negedge clk);
    check_cycle();

    rst_n  = live;
    sync_d = SYNC_W'(xorshift(rng));
    bit_d  = xorshift(rng) % 2 == 1;
    if (!live && live_hist[0]) sync_resets++;
    live_hist = {live_hist[0], live};
    sync_hist = {sync_hist[0], sync_d};
    bit_hist  = {bit_hist[0], bit_d};

    if (fill_address >= 0) begin
      ram1_en    = fill_address < RAM1_DEPTH;
      ram1_we    = 1'b1;
      ram1_addr  = RAM1_ADDR_W'(fill_address);
      ram1_wdata = RAM1_WIDTH'(xorshift(rng));
      ram2_we    = 1'b1;
      ram2_waddr = RAM2_ADDR_W'(fill_address);
      ram2_wdata = RAM2_WIDTH'({xorshift(rng), xorshift(rng)});
      ram2_re    = 1'b0;
      ram2_raddr = '0;
    end else begin
      ram1_en    = xorshift_below(rng, 4) != 0;
      ram1_we    = xorshift_below(rng, 2) == 0;
      ram1_addr  = RAM1_ADDR_W'(xorshift_below(rng, RAM1_DEPTH));
      ram1_wdata = RAM1_WIDTH'(xorshift(rng));
      ram2_we    = xorshift_below(rng, 3) != 0;
      ram2_waddr = RAM2_ADDR_W'(xorshift(rng));
      ram2_wdata = RAM2_WIDTH'({xorshift(rng), xorshift(rng)});
      ram2_re    = xorshift_below(rng, 3) != 0;
      ram2_raddr = xorshift_below(rng, 4) == 0 ? ram2_waddr : RAM2_ADDR_W'(xorshift(rng));
    end

    // One-port: a write leaves the read data as it was
    if (ram1_en && !ram1_we) begin
      ram1_expect       = ram1_model[ram1_addr];
      ram1_expect_known = ram1_known[ram1_addr];
      ram1_reads++;
    end else if (ram1_expect_known) begin
      ram1_holds++;
    end
    if (ram1_en && ram1_we) begin
      ram1_model[ram1_addr] = ram1_wdata;
      ram1_known[ram1_addr] = 1'b1;
    end

    // Two-port: a read of the word being written returns the old word
    if (ram2_re) begin
      ram2_expect       = ram2_model[ram2_raddr];
      ram2_expect_known = ram2_known[ram2_raddr];
      ram2_reads++;
      if (ram2_we && ram2_waddr == ram2_raddr && ram2_expect_known) ram2_collisions++;
    end else if (ram2_expect_known) begin
      ram2_holds++;
    end
    if (ram2_we) begin
      ram2_model[ram2_waddr] = ram2_wdata;
      ram2_known[ram2_waddr] = 1'b1;
    end

    cycle++;
  endtask

  // MAIN
  initial begin
    bit passed;

    seed = count_from_args("seed", 1);
    rng = {32'h6A09_E667, seed} ^ 64'hBB67_AE85_84CA_A73B;
    if (rng == 0) rng = 1;

    cycle             = 0;
    live_hist         = '0;
    sync_hist         = '0;
    bit_hist          = '0;
    ram1_expect       = '0;
    ram1_expect_known = 1'b0;
    ram2_expect       = '0;
    ram2_expect_known = 1'b0;
    foreach (ram1_known[address]) ram1_known[address] = 1'b0;
    foreach (ram2_known[address]) ram2_known[address] = 1'b0;

    for (int count = 0; count < 3; count++) step(1'b0, -1);
    for (int address = 0; address < int'(RAM2_DEPTH); address++) step(1'b1, address);
    for (int unsigned count = 0; count < CYCLES; count++) begin
      step(xorshift_below(rng, 500) != 0, -1);
    end
    step(1'b1, -1);

    passed = mismatches == 0 && checks > 0 && sync_resets > 1 && ram1_reads > 0 && ram1_holds > 0 &&
             ram2_reads > 0 && ram2_collisions > 0 && ram2_holds > 0;
    $display("test_lib seed=%0d cycles=%0d checks=%0d mismatches=%0d resets=%0d collisions=%0d %s",
             seed, cycle, checks, mismatches, sync_resets, ram2_collisions,
             passed ? "PASS" : "FAIL");
    end_run(passed, "tb_lib");
  end

endmodule
