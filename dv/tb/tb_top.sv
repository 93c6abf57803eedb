module tb_top;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;
  import tq_top_test_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  tq_cmd_if cif (clk);
  tq_apb_if apb (clk);
  tq_pwr_if pwr (clk);
  tq_ring_if ring (clk);

  initial begin
    cif.rst_n = 1'b0;
    cif.sched_valid = '0;
    pwr.pwr_valid = 1'b0;
    pwr.pwr_sample = '0;
    pwr.pwr_status = '0;
    pwr.temp_valid = 1'b0;
    pwr.temp_dimm = 1'b0;
    pwr.temp_sample = '0;
    pwr.temp_status = '0;
    pwr.emergency = 1'b0;
    ring.in_valid = 1'b0;
    ring.in_data = '0;
  end

  tq_top dut (
    .clk              (clk),
    .rst_n            (cif.rst_n),
    .sched_valid_i    (cif.sched_valid),
    .sched_ca0_i      (cif.sched_ca0),
    .sched_ca1_i      (cif.sched_ca1),
    .sched_cs_i       (cif.sched_cs),
    .sched_slot_i     (cif.sched_slot),
    .sched_class_i    (cif.sched_class),
    .sched_accept_o   (cif.sched_accept),
    .hint_pullin_o    (cif.hint_pullin),
    .hint_urgent_o    (cif.hint_urgent),
    .hint_rfm_o       (cif.hint_rfm),
    .hint_powerdown_o (cif.hint_powerdown),
    .hint_rh_hot_o    (cif.hint_rh_hot),
    .phy_valid_o      (cif.phy_valid),
    .phy_ca0_o        (cif.phy_ca0),
    .phy_ca1_o        (cif.phy_ca1),
    .phy_cs_o         (cif.phy_cs),
    .phy_slot_o       (cif.phy_slot),
    .pwr_valid_i      (pwr.pwr_valid),
    .pwr_sample_i     (pwr.pwr_sample),
    .pwr_status_i     (pwr.pwr_status),
    .temp_valid_i     (pwr.temp_valid),
    .temp_dimm_i      (pwr.temp_dimm),
    .temp_sample_i    (pwr.temp_sample),
    .temp_status_i    (pwr.temp_status),
    .emergency_i      (pwr.emergency),
    .PSEL             (apb.psel),
    .PENABLE          (apb.penable),
    .PWRITE           (apb.pwrite),
    .PADDR            (apb.paddr),
    .PWDATA           (apb.pwdata),
    .PSTRB            (apb.pstrb),
    .PPROT            (apb.pprot),
    .PRDATA           (apb.prdata),
    .PREADY           (apb.pready),
    .PSLVERR          (apb.pslverr),
    .irq_o            (cif.irq),
    .pool_valid_i     (ring.in_valid),
    .pool_data_i      (ring.in_data),
    .pool_valid_o     (ring.out_valid),
    .pool_data_o      (ring.out_data)
  );

  assign cif.pready = apb.pready;

  // TEST SELECTION
  initial begin
    string name;
    int unsigned seed;
    tq_top_test test;
    if (!$value$plusargs("test=%s", name)) name = "path_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    tq_top_test_pkg::pwr_vif = pwr;
    tq_pool_test_pkg::ring_vif = ring;
    test = tq_top_test_pkg::create(name, cif, apb, seed);
    if (test == null) test = tq_ref_test_pkg::create(name, cif, apb, seed);
    if (test == null) test = tq_pwr_test_pkg::create(name, cif, apb, seed);
    if (test == null) test = tq_stats_test_pkg::create(name, cif, apb, seed);
    if (test == null) test = tq_therm_test_pkg::create(name, cif, apb, seed);
    if (test == null) test = tq_credit_test_pkg::create(name, cif, apb, seed);
    if (test == null) test = tq_pool_test_pkg::create(name, cif, apb, seed);
    if (test == null) test = tq_tenant_test_pkg::create(name, cif, apb, seed);
    if (test == null) test = tq_rh_test_pkg::create(name, cif, apb, seed);
    if (test == null) test = tq_loop_entry_test_pkg::create(name, cif, apb, seed);
    if (test == null) begin
      $display("FAIL %s seed=%0d: no such test", name, seed);
      $fatal(1);
    end
    test.run();
    if (test.errors == 0) begin
      $display("PASS %s seed=%0d", name, seed);
      $finish;
    end else begin
      $display("FAIL %s seed=%0d errors=%0d", name, seed, test.errors);
      $fatal(1);
    end
  end
endmodule
