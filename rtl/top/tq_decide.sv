// Command path and permit units, the decision-to-permit loop in one module and one layout partition.
module tq_decide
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

    // SCHEDULER RESPONSE AND PHY COMMAND LANES
    output logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             sched_accept_o,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0]             phy_valid_o,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca0_o,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][  CA_W-1:0] phy_ca1_o,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] phy_cs_o,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] phy_slot_o,

    // FROM THE OTHER PARTITIONS
    tq_cfg_if.unit   cfg_if,
    tq_telem_if.unit telem_if,
    tq_therm_if.unit therm_if,
    tq_limit_if.unit limit_if,

    // ENERGY CREDIT, REFILL IN AND PERMIT STATE OUT
    tq_ecredit_if.credit ecredit_out,

    // TO THE OTHER PARTITIONS
    tq_cand_if.fwd      cand_out,
    tq_issue_if.gate    issue_out,
    tq_ref_if.ref_guard ref_out,
    tq_tenant_if.source tenant_out,
    tq_rh_if.source     rh_out
);

  tq_cand_if cand_if ();
  tq_issue_if issue_if ();
  tq_ref_if ref_if ();
  tq_faw_if faw_if ();
  tq_budget_if budget_if ();
  tq_cas_if cas_if ();
  tq_ecredit_if ecredit_if ();
  tq_tenant_if tenant_if ();
  tq_rh_if rh_if ();

  // COMMAND PATH
  tq_cmd_tap u_cmd_tap (
      .clk        (clk),
      .rst_n      (rst_n),
      .sched_valid(sched_valid_i),
      .sched_ca0  (sched_ca0_i),
      .sched_ca1  (sched_ca1_i),
      .sched_cs   (sched_cs_i),
      .sched_slot (sched_slot_i),
      .sched_class(sched_class_i),
      .cfg_if     (cfg_if),
      .cand_if    (cand_if.tap)
  );

  tq_faw_track u_faw_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_if  (cfg_if),
      .issue_if(issue_if.unit),
      .faw_if  (faw_if.faw)
  );

  tq_gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if),
      .cand_if     (cand_if.unit),
      .faw_if      (faw_if.gate),
      .budget_if   (budget_if.gate),
      .cas_if      (cas_if.gate),
      .ref_if      (ref_if.gate),
      .therm_if    (therm_if),
      .ecredit_if  (ecredit_if.gate),
      .tenant_if   (tenant_if.gate),
      .rh_if       (rh_if.gate),
      .issue_if    (issue_if.gate),
      .sched_accept(sched_accept_o),
      .phy_valid   (phy_valid_o),
      .phy_ca0     (phy_ca0_o),
      .phy_ca1     (phy_ca1_o),
      .phy_cs      (phy_cs_o),
      .phy_slot    (phy_slot_o)
  );

  // PERMIT UNITS
  tq_ref_guard u_ref_guard (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_if  (cfg_if),
      .issue_if(issue_if.unit),
      .telem_if(telem_if),
      .rh_if   (rh_if.ref_guard),
      .ref_if  (ref_if.ref_guard)
  );

  tq_act_budget u_act_budget (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if),
      .issue_if (issue_if.unit),
      .limit_if (limit_if),
      .cand_if  (cand_if.unit),
      .tenant_if(tenant_if.budget),
      .budget_if(budget_if.budget)
  );

  tq_tenant u_tenant (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if),
      .issue_if (issue_if.unit),
      .cand_if  (cand_if.unit),
      .tenant_if(tenant_if.tenant)
  );

  tq_rh_steer u_rh_steer (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_if  (cfg_if),
      .issue_if(issue_if.unit),
      .rh_if   (rh_if.steer)
  );

  tq_cas_limit u_cas_limit (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_if  (cfg_if),
      .issue_if(issue_if.unit),
      .limit_if(limit_if),
      .therm_if(therm_if),
      .cas_if  (cas_if.cas)
  );

  tq_energy_credit u_energy_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_if    (cfg_if),
      .issue_if  (issue_if.unit),
      .ecredit_if(ecredit_if.credit)
  );

  // ENERGY CREDIT PORTS
  assign ecredit_if.in_force     = ecredit_out.in_force;
  assign ecredit_if.refill       = ecredit_out.refill;
  assign ecredit_out.permit      = ecredit_if.permit;
  assign ecredit_out.level       = ecredit_if.level;
  assign ecredit_out.credit_held = ecredit_if.credit_held;

  // OUTPUTS TO THE OTHER PARTITIONS
  assign cand_out.cand      = cand_if.cand;
  assign cand_out.now       = cand_if.now;

  assign issue_out.lane     = issue_if.lane;
  assign issue_out.outcome  = issue_if.outcome;
  assign issue_out.stalled  = issue_if.stalled;
  assign issue_out.offered  = issue_if.offered;
  assign issue_out.withheld = issue_if.withheld;
  assign issue_out.charged  = issue_if.charged;
  assign issue_out.credit_out = issue_if.credit_out;
  assign issue_out.other_out  = issue_if.other_out;
  assign issue_out.tenant_out = issue_if.tenant_out;
  assign issue_out.split_out  = issue_if.split_out;
  assign issue_out.split_clear = issue_if.split_clear;
  assign issue_out.hot_pass   = issue_if.hot_pass;
  assign issue_out.steered    = issue_if.steered;

  assign ref_out.col_exempt = ref_if.col_exempt;
  assign ref_out.act_block  = ref_if.act_block;
  assign ref_out.pullin     = ref_if.pullin;
  assign ref_out.urgent     = ref_if.urgent;
  assign ref_out.rfm_req    = ref_if.rfm_req;
  assign ref_out.hot        = ref_if.hot;
  assign ref_out.mmt_reach  = ref_if.mmt_reach;
  assign ref_out.mmt_bank   = ref_if.mmt_bank;

  assign rh_out.hot_level   = rh_if.hot_level;
  assign rh_out.in_force    = rh_if.in_force;
  assign rh_out.gap         = rh_if.gap;
  assign rh_out.dropped     = rh_if.dropped;

  assign tenant_out.allow   = tenant_if.allow;
  assign tenant_out.sum     = tenant_if.sum;
  assign tenant_out.reached = tenant_if.reached;

endmodule
