interface tq_cmd_if
  import tq_pkg::*;
(
  input logic clk
);
  logic rst_n;

  // SCHEDULER OFFER
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             sched_valid;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][CA_W-1:0]   sched_ca0;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][CA_W-1:0]   sched_ca1;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][RANK_W-1:0] sched_cs;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][SLOT_W-1:0] sched_slot;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] sched_class;

  // RESPONSE AND HINTS
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]  sched_accept;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_pullin;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_urgent;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_rfm;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint_powerdown;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] hint_rh_hot;

  // PHY LANES
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0]             phy_valid;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0]   phy_ca0;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0]   phy_ca1;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] phy_cs;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] phy_slot;

  // Outputs that must also stay low in reset
  logic pready;
  logic irq;
endinterface
