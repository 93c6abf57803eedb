// Issue bus of the harnesses whose unit only reads it, driven from free lanes.
module tq_formal_issue
  import tq_pkg::*;
(
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0]               lane_valid,
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0]               lane_act,
    input cmd_class_e [NUM_SUBCH-1:0][ NUM_PASS-1:0]               lane_other,  // class if no activate
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0][  RANK_W-1:0] lane_rank,
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0][    BG_W-1:0] lane_bg,
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0][    BA_W-1:0] lane_ba,
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0][  SLOT_W-1:0] lane_slot,
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0]               lane_forced,
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0][TENANT_W-1:0] lane_tenant,
    input logic       [NUM_SUBCH-1:0][NUM_RANKS-1:0]               stalled,
    input logic       [NUM_SUBCH-1:0][NUM_RANKS-1:0]               hot_pass,
    tq_issue_if.gate                                               issue_if
);

  // LANES
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        issue_if.lane[s][l]        = '0;
        issue_if.lane[s][l].valid  = lane_valid[s][l];
        issue_if.lane[s][l].cls    = lane_act[s][l] ? CLS_ACT : lane_other[s][l];
        issue_if.lane[s][l].rank   = lane_rank[s][l];
        issue_if.lane[s][l].bg     = lane_bg[s][l];
        issue_if.lane[s][l].ba     = lane_ba[s][l];
        issue_if.lane[s][l].slot   = lane_slot[s][l];
        issue_if.lane[s][l].forced = lane_forced[s][l];
        issue_if.lane[s][l].index  = CAND_W'(l);
        issue_if.lane[s][l].tenant = lane_tenant[s][l];
      end
    end
  end

  // RANK AND CANDIDATE FLAGS
  assign issue_if.outcome     = '0;
  assign issue_if.stalled     = stalled;
  assign issue_if.offered     = '0;
  assign issue_if.withheld    = '0;
  assign issue_if.charged     = '0;
  assign issue_if.credit_out  = '0;
  assign issue_if.other_out   = '0;
  assign issue_if.tenant_out  = '0;
  assign issue_if.split_out   = '0;
  assign issue_if.split_clear = '0;
  assign issue_if.hot_pass    = hot_pass;
  assign issue_if.steered     = '0;

endmodule
