// Top level of the register tests: tq_top with idle telemetry and an APB master.
module tb_reg_top;
  import tq_pkg::*;
  import tq_reg_test_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  tq_apb_if apb (.clk(clk));
  tq_reg_tb_if tb (.clk(clk));

  // DUT
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             sched_accept;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]            hint_pullin, hint_urgent, hint_rfm;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]            hint_powerdown;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0]   phy_ca1;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] phy_cs;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] phy_slot;

  assign tb.pready = apb.pready;

  tq_top dut (
    .clk             (clk),
    .rst_n           (tb.rst_n),
    .sched_valid_i   (tb.sched_valid),
    .sched_ca0_i     (tb.sched_ca0),
    .sched_ca1_i     (tb.sched_ca1),
    .sched_cs_i      (tb.sched_cs),
    .sched_slot_i    (tb.sched_slot),
    .sched_class_i   (tb.sched_class),
    .sched_accept_o  (sched_accept),
    .hint_pullin_o   (hint_pullin),
    .hint_urgent_o   (hint_urgent),
    .hint_rfm_o      (hint_rfm),
    .hint_powerdown_o(hint_powerdown),
    .hint_rh_hot_o   (tb.rh_hot),
    .phy_valid_o     (tb.phy_valid),
    .phy_ca0_o       (tb.phy_ca0),
    .phy_ca1_o       (phy_ca1),
    .phy_cs_o        (phy_cs),
    .phy_slot_o      (phy_slot),
    .pwr_valid_i     (1'b0),
    .pwr_sample_i    (16'h0),
    .pwr_status_i    (16'h0),
    .temp_valid_i    (1'b0),
    .temp_dimm_i     (1'b0),
    .temp_sample_i   (16'h0),
    .temp_status_i   (16'h0),
    .emergency_i     (1'b0),
    .PSEL            (apb.psel),
    .PENABLE         (apb.penable),
    .PWRITE          (apb.pwrite),
    .PADDR           (apb.paddr),
    .PWDATA          (apb.pwdata),
    .PSTRB           (apb.pstrb),
    .PPROT           (apb.pprot),
    .PRDATA          (apb.prdata),
    .PREADY          (apb.pready),
    .PSLVERR         (apb.pslverr),
    .irq_o           (tb.irq),
    .pool_valid_i    (tb.inject_valid || (tb.ring_loop && tb.pool_valid_out)),
    .pool_data_i     (tb.inject_valid ? tb.inject_data : tb.ring_loop ? tb.pool_data_out : '0),
    .pool_valid_o    (tb.pool_valid_out),
    .pool_data_o     (tb.pool_data_out)
  );

  // MAIN
  initial begin
    tq_reg_test t;
    string name;
    int seed;
    bit passed;

    if (!$value$plusargs("test=%s", name)) name = "reg_reset";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    t = new(tb, apb, name, seed);
    t.run(passed);
    if (!passed) $fatal(1, "%s failed", name);
    $finish;
  end

  // Watchdog against a hung test
  initial begin
    #(20_000_000);
    $display("FAIL watchdog after %0d cycles", tb.cycle);
    $fatal(1, "watchdog");
  end

endmodule
