// Turquino-DPC: power capping and command throttling for one DDR5 channel.
module tq_top
  import tq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SCHEDULER OFFER
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             sched_valid_i,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][  CA_W-1:0] sched_ca0_i,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][  CA_W-1:0] sched_ca1_i,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][RANK_W-1:0] sched_cs_i,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][SLOT_W-1:0] sched_slot_i,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] sched_class_i,

    // SCHEDULER RESPONSE AND HINTS
    output logic [NUM_SUBCH-1:0][ NUM_CAND-1:0] sched_accept_o,
    output logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_pullin_o,
    output logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_urgent_o,
    output logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_rfm_o,
    output logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_powerdown_o,
    output logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] hint_rh_hot_o,

    // PHY COMMAND LANES
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0]             phy_valid_o,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca0_o,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca1_o,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] phy_cs_o,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] phy_slot_o,

    // TELEMETRY
    input logic              pwr_valid_i,
    input logic [  MW_W-1:0] pwr_sample_i,
    input logic [      15:0] pwr_status_i,
    input logic              temp_valid_i,
    input logic              temp_dimm_i,
    input logic [TEMP_W-1:0] temp_sample_i,
    input logic [      15:0] temp_status_i,

    // BOARD EMERGENCY (asynchronous)
    input logic emergency_i,

    // APB4
    input  logic                  PSEL,
    input  logic                  PENABLE,
    input  logic                  PWRITE,
    input  logic [APB_ADDR_W-1:0] PADDR,
    input  logic [APB_DATA_W-1:0] PWDATA,
    input  logic [           3:0] PSTRB,
    input  logic [           2:0] PPROT,
    output logic [APB_DATA_W-1:0] PRDATA,
    output logic                  PREADY,
    output logic                  PSLVERR,

    output logic irq_o,

    // BUDGET POOLING RING
    input  logic              pool_valid_i,
    input  logic [FLIT_W-1:0] pool_data_i,
    output logic              pool_valid_o,
    output logic [FLIT_W-1:0] pool_data_o
);

  // UNIT INTERFACES
  tq_cfg_if cfg_if ();
  tq_cand_if cand_if ();
  tq_issue_if issue_if ();
  tq_ref_if ref_if ();
  tq_limit_if limit_if ();
  tq_telem_if telem_if ();
  tq_energy_if energy_if ();
  tq_therm_if therm_if ();
  tq_loop_if loop_if ();
  tq_ecredit_if ecredit_if ();
  tq_regbus_if stats_bus ();
  tq_pool_if pool_if ();
  tq_tenant_if tenant_if ();
  tq_rh_if rh_if ();

  // REGISTERS
  tq_csr u_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (PSEL),
      .penable  (PENABLE),
      .pwrite   (PWRITE),
      .paddr    (PADDR),
      .pwdata   (PWDATA),
      .pstrb    (PSTRB),
      .pprot    (PPROT),
      .prdata   (PRDATA),
      .pready   (PREADY),
      .pslverr  (PSLVERR),
      .irq      (irq_o),
      .cfg_if   (cfg_if.csr),
      .stats_bus(stats_bus.host),
      .telem_if (telem_if.unit),
      .therm_if (therm_if.unit),
      .loop_if  (loop_if.unit)
  );

  // DECISION AND PERMITS
  tq_decide u_decide (
      .clk           (clk),
      .rst_n         (rst_n),
      .sched_valid_i (sched_valid_i),
      .sched_ca0_i   (sched_ca0_i),
      .sched_ca1_i   (sched_ca1_i),
      .sched_cs_i    (sched_cs_i),
      .sched_slot_i  (sched_slot_i),
      .sched_class_i (sched_class_i),
      .sched_accept_o(sched_accept_o),
      .phy_valid_o   (phy_valid_o),
      .phy_ca0_o     (phy_ca0_o),
      .phy_ca1_o     (phy_ca1_o),
      .phy_cs_o      (phy_cs_o),
      .phy_slot_o    (phy_slot_o),
      .cfg_if        (cfg_if.unit),
      .telem_if      (telem_if.unit),
      .therm_if      (therm_if.unit),
      .limit_if      (limit_if.unit),
      .ecredit_out   (ecredit_if.credit),
      .cand_out      (cand_if.fwd),
      .issue_out     (issue_if.gate),
      .ref_out       (ref_if.ref_guard),
      .tenant_out    (tenant_if.source),
      .rh_out        (rh_if.source)
  );

  // STATISTICS
  tq_stats u_stats (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if.unit),
      .cand_if  (cand_if.stats),
      .issue_if (issue_if.unit),
      .ref_if   (ref_if.unit),
      .telem_if (telem_if.unit),
      .energy_if(energy_if.unit),
      .therm_if (therm_if.unit),
      .loop_if  (loop_if.unit),
      .ecredit_if(ecredit_if.unit),
      .pool_if  (pool_if.stats),
      .tenant_if(tenant_if.stats),
      .rh_if    (rh_if.stats),
      .stats_bus(stats_bus.target)
  );

  // POWER AND THERMAL
  tq_cap_loop u_cap_loop (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if.unit),
      .telem_if (telem_if.unit),
      .energy_if(energy_if.unit),
      .therm_if (therm_if.unit),
      .limit_if (limit_if.loop),
      .ecredit_if(ecredit_if.loop),
      .loop_if  (loop_if.loop),
      .pool_if  (pool_if.loop)
  );

  // BUDGET POOLING
  logic              ring_valid;
  logic [FLIT_W-1:0] ring_data;

  tq_pool u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if.unit),
      .pool_if     (pool_if.pool),
      .ring_valid_i(pool_valid_i),
      .ring_data_i (pool_data_i),
      .ring_valid_o(ring_valid),
      .ring_data_o (ring_data)
  );

  tq_telem u_telem (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_if     (cfg_if.unit),
      .energy_if  (energy_if.unit),
      .pwr_valid  (pwr_valid_i),
      .pwr_sample (pwr_sample_i),
      .pwr_status (pwr_status_i),
      .temp_valid (temp_valid_i),
      .temp_dimm  (temp_dimm_i),
      .temp_sample(temp_sample_i),
      .temp_status(temp_status_i),
      .telem_if   (telem_if.telem)
  );

  tq_energy_est u_energy_est (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if.unit),
      .issue_if (issue_if.unit),
      .energy_if(energy_if.energy)
  );

  tq_thermal u_thermal (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if.unit),
      .telem_if    (telem_if.unit),
      .issue_if    (issue_if.unit),
      .emergency_in(emergency_i),
      .therm_if    (therm_if.thermal)
  );

  // HINT PORTS
  assign hint_pullin_o    = ref_if.pullin;
  assign hint_urgent_o    = ref_if.urgent;
  assign hint_rfm_o       = ref_if.rfm_req;
  assign hint_powerdown_o = therm_if.pd_req;
  assign hint_rh_hot_o    = ref_if.hot;

  // RING OUTPUT
  assign pool_valid_o     = ring_valid && rst_n;
  assign pool_data_o      = rst_n ? ring_data : '0;

endmodule
