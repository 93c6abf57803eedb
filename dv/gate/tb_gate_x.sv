`timescale 1ns / 1ps

module tb_gate_x;
  import tq_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 200;
  localparam int ACCESS_TIMEOUT = 16;  // access cycles before an APB access counts as hung
  localparam int STATS_WAIT_STATES = 3;
  localparam logic [APB_ADDR_W-1:0] ID_ADDR = 12'h000;
  localparam logic [APB_DATA_W-1:0] ID_RESET = 32'h5451_0100;
  localparam logic [APB_ADDR_W-1:0] THROTTLED_CYCLES_ADDR = 12'h800;

  // The clock starts high, so the first falling edge comes before any rising edge and the checks
  // see the outputs while every flop is still unknown.
  logic clk = 1'b1;
  always #5 clk = ~clk;

  logic rst_n;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] sched_valid;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][CA_W-1:0] sched_ca0;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][CA_W-1:0] sched_ca1;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][RANK_W-1:0] sched_cs;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][SLOT_W-1:0] sched_slot;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] sched_class;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] sched_accept;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_pullin;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_urgent;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_rfm;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_powerdown;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] hint_rh_hot;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0] phy_valid;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0] phy_ca0;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0] phy_ca1;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] phy_cs;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] phy_slot;
  logic pwr_valid;
  logic [MW_W-1:0] pwr_sample;
  logic [15:0] pwr_status;
  logic temp_valid;
  logic temp_dimm;
  logic [TEMP_W-1:0] temp_sample;
  logic [15:0] temp_status;
  logic emergency;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_STRB_W-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic pool_valid_in;
  logic [31:0] pool_data_in;
  logic pool_valid_out;
  logic [31:0] pool_data_out;

  tq_top dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_valid_i   (sched_valid),
      .sched_ca0_i     (sched_ca0),
      .sched_ca1_i     (sched_ca1),
      .sched_cs_i      (sched_cs),
      .sched_slot_i    (sched_slot),
      .sched_class_i   (sched_class),
      .sched_accept_o  (sched_accept),
      .hint_pullin_o   (hint_pullin),
      .hint_urgent_o   (hint_urgent),
      .hint_rfm_o      (hint_rfm),
      .hint_powerdown_o(hint_powerdown),
      .hint_rh_hot_o   (hint_rh_hot),
      .phy_valid_o     (phy_valid),
      .phy_ca0_o       (phy_ca0),
      .phy_ca1_o       (phy_ca1),
      .phy_cs_o        (phy_cs),
      .phy_slot_o      (phy_slot),
      .pwr_valid_i     (pwr_valid),
      .pwr_sample_i    (pwr_sample),
      .pwr_status_i    (pwr_status),
      .temp_valid_i    (temp_valid),
      .temp_dimm_i     (temp_dimm),
      .temp_sample_i   (temp_sample),
      .temp_status_i   (temp_status),
      .emergency_i     (emergency),
      .PSEL            (psel),
      .PENABLE         (penable),
      .PWRITE          (pwrite),
      .PADDR           (paddr),
      .PWDATA          (pwdata),
      .PSTRB           (pstrb),
      .PPROT           (pprot),
      .PRDATA          (prdata),
      .PREADY          (pready),
      .PSLVERR         (pslverr),
      .irq_o           (irq),
      .pool_valid_i    (pool_valid_in),
      .pool_data_i     (pool_data_in),
      .pool_valid_o    (pool_valid_out),
      .pool_data_o     (pool_data_out)
  );

  int errors = 0;
  int cycle = 0;
  int reset_checks = 0;
  int run_checks = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // OUTPUT CHECKS
  // Inputs change just after the rising edge and outputs are sampled at the falling edge, so
  // every check sees one settled cycle.
  always @(negedge clk) begin
    if (rst_n === 1'b0) begin
      reset_checks++;
      if (sched_accept !== '0) fail($sformatf("sched_accept_o=%b in reset", sched_accept));
      if (phy_valid !== '0) fail($sformatf("phy_valid_o=%b in reset", phy_valid));
      if (hint_pullin !== '0) fail($sformatf("hint_pullin_o=%b in reset", hint_pullin));
      if (hint_urgent !== '0) fail($sformatf("hint_urgent_o=%b in reset", hint_urgent));
      if (hint_rfm !== '0) fail($sformatf("hint_rfm_o=%b in reset", hint_rfm));
      if (hint_powerdown !== '0) fail($sformatf("hint_powerdown_o=%b in reset", hint_powerdown));
      if (hint_rh_hot !== '0) fail($sformatf("hint_rh_hot_o=%h in reset", hint_rh_hot));
      if (pready !== 1'b0) fail($sformatf("PREADY=%b in reset", pready));
      if (irq !== 1'b0) fail($sformatf("irq_o=%b in reset", irq));
      if (pool_valid_out !== 1'b0) fail($sformatf("pool_valid_o=%b in reset", pool_valid_out));
    end else begin
      run_checks++;
      if ($isunknown(sched_accept)) fail($sformatf("sched_accept_o=%b", sched_accept));
      if ($isunknown(phy_valid)) fail($sformatf("phy_valid_o=%b", phy_valid));
      if ($isunknown(hint_pullin)) fail($sformatf("hint_pullin_o=%b", hint_pullin));
      if ($isunknown(hint_urgent)) fail($sformatf("hint_urgent_o=%b", hint_urgent));
      if ($isunknown(hint_rfm)) fail($sformatf("hint_rfm_o=%b", hint_rfm));
      if ($isunknown(hint_powerdown)) fail($sformatf("hint_powerdown_o=%b", hint_powerdown));
      if ($isunknown(hint_rh_hot)) fail($sformatf("hint_rh_hot_o=%h", hint_rh_hot));
      if ($isunknown(pready)) fail($sformatf("PREADY=%b", pready));
      if ($isunknown(pslverr)) fail($sformatf("PSLVERR=%b", pslverr));
      if ($isunknown(irq)) fail($sformatf("irq_o=%b", irq));
      if ($isunknown(pool_valid_out)) fail($sformatf("pool_valid_o=%b", pool_valid_out));
    end
  end

  always @(posedge clk) cycle++;

  // APB READ
  // Drives the setup cycle in the current cycle and returns the wait states of the access.
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output logic error, output int wait_states);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(posedge clk);
    #1 penable = 1'b1;
    wait_states = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      wait_states++;
      if (wait_states == ACCESS_TIMEOUT) break;
      @(posedge clk);
      #1;
    end
    data = prdata;
    error = pslverr;
    @(posedge clk);
    #1 psel = 1'b0;
    penable = 1'b0;
  endtask

  // STIMULUS
  initial begin
    logic [APB_DATA_W-1:0] data;
    logic error;
    int wait_states;

    rst_n = 1'b0;
    sched_valid = '0;
    sched_ca0 = '0;
    sched_ca1 = '0;
    sched_cs = '0;
    sched_slot = '0;
    sched_class = '0;
    pwr_valid = 1'b0;
    pwr_sample = '0;
    pwr_status = '0;
    temp_valid = 1'b0;
    temp_dimm = 1'b0;
    temp_sample = '0;
    temp_status = '0;
    emergency = 1'b0;
    pool_valid_in = 1'b0;
    pool_data_in = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = 3'b001;

    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;

    // Register block, no wait state
    apb_read(ID_ADDR, data, error, wait_states);
    if (wait_states >= ACCESS_TIMEOUT) fail("ID read in the first cycle after reset never completed");
    else if (wait_states != 0) fail($sformatf("ID read took %0d wait states, expected 0", wait_states));
    if (data !== ID_RESET) fail($sformatf("ID read 0x%08h, expected 0x%08h", data, ID_RESET));
    if (error !== 1'b0) fail($sformatf("ID read PSLVERR=%b", error));

    // Statistics block, three wait states
    apb_read(THROTTLED_CYCLES_ADDR, data, error, wait_states);
    if (wait_states >= ACCESS_TIMEOUT) fail("THROTTLED_CYCLES read never completed");
    else if (wait_states != STATS_WAIT_STATES)
      fail($sformatf("THROTTLED_CYCLES read took %0d wait states, expected %0d", wait_states,
                     STATS_WAIT_STATES));
    if (data !== '0) fail($sformatf("THROTTLED_CYCLES read 0x%08h with no offers, expected 0", data));
    if (error !== 1'b0) fail($sformatf("THROTTLED_CYCLES read PSLVERR=%b", error));

    repeat (IDLE_CYCLES) @(posedge clk);
    @(negedge clk);

    if (reset_checks < RESET_CYCLES) fail($sformatf("only %0d reset cycles checked", reset_checks));
    if (run_checks < IDLE_CYCLES) fail($sformatf("only %0d cycles after reset checked", run_checks));
    if (errors == 0) begin
      $display("PASS gate_x reset_cycles=%0d cycles_after_reset=%0d", reset_checks, run_checks);
      $finish;
    end
    $display("FAIL gate_x errors=%0d", errors);
    $fatal(1);
  end
endmodule
