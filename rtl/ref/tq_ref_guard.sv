// Refresh guard: refresh debt, pull-in and urgent requests, and RAA counts per bank.
module tq_ref_guard
  import tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tq_cfg_if.unit cfg_if,
    tq_issue_if.unit issue_if,
    tq_telem_if.unit telem_if,
    tq_rh_if.ref_guard rh_if,
    tq_ref_if.ref_guard ref_if
);

  localparam int unsigned DEBT_W = 5;  // -16..15, holds -PULLIN up to 15

  // INPUTS
  issue_t [NUM_SUBCH-1:0][ NUM_PASS-1:0] lane;
  logic   [NUM_SUBCH-1:0][NUM_RANKS-1:0] stalled;

  assign lane    = issue_if.lane;
  assign stalled = issue_if.stalled;

  // HOT DIMMS
  logic [NUM_DIMMS-1:0]              hot;
  logic [NUM_DIMMS-1:0][TREFI_W-1:0] interval;

  always_comb begin
    for (int d = 0; d < NUM_DIMMS; d++) begin
      hot[d] = telem_if.temp_lost[d] ||
          ($signed(telem_if.temp_raw[d]) > $signed(cfg_if.cfg.temp_high));
      interval[d] = hot[d] ? {1'b0, cfg_if.cfg.trefi[TREFI_W-1:1]} : cfg_if.cfg.trefi;
    end
  end

  // LANE DECODE PER RANK
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_PASS-1:0] hit;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_PASS-1:0] act;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_PASS-1:0] ref_ab;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_PASS-1:0] ref_sb;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_PASS-1:0] rfm_ab;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_PASS-1:0] rfm_sb;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_PASS-1:0] sr_entry;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_PASS-1:0] sr_exit;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][BA_W-1:0] lane_ba;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][BANK_W-1:0] lane_bank;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        lane_ba[s][l]   = lane[s][l].ba;
        lane_bank[s][l] = {lane[s][l].bg, lane[s][l].ba};
        for (int r = 0; r < NUM_RANKS; r++) begin
          hit[s][r][l]      = lane[s][l].valid && lane[s][l].rank == RANK_W'(r);
          act[s][r][l]      = hit[s][r][l] && lane[s][l].cls == CLS_ACT;
          ref_ab[s][r][l]   = hit[s][r][l] && lane[s][l].cls == CLS_REF_AB;
          ref_sb[s][r][l]   = hit[s][r][l] && lane[s][l].cls == CLS_REF_SB;
          rfm_ab[s][r][l]   = hit[s][r][l] && lane[s][l].cls == CLS_RFM_AB;
          rfm_sb[s][r][l]   = hit[s][r][l] && lane[s][l].cls == CLS_RFM_SB;
          sr_entry[s][r][l] = hit[s][r][l] && lane[s][l].cls == CLS_SRE;
          sr_exit[s][r][l]  = hit[s][r][l] && lane[s][l].cls == CLS_EXIT;
        end
      end
    end
  end

  // RANKS
  // Debt and counts are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][   DEBT_W-1:0]            debt;  // signed
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0][RAA_W-1:0] raa_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]            act_block_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                           urgent_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                           pullin_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                           rfm_req_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]            hot_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                           mmt_reach_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][   BANK_W-1:0]            mmt_bank_q;

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      tq_ref_rank #(
          .DEBT_W(DEBT_W)
      ) u_rank (
          .clk           (clk),
          .rst_n         (rst_n),
          .interval      (interval[r/RANKS_PER_DIMM]),
          .postpone_limit(cfg_if.cfg.postpone_limit),
          .pullin_limit  (cfg_if.cfg.pullin_limit),
          .pullin_timeout(cfg_if.cfg.pullin_timeout),
          .ref_ab        (ref_ab[s][r]),
          .ref_sb        (ref_sb[s][r]),
          .sr_entry      (sr_entry[s][r]),
          .sr_exit       (sr_exit[s][r]),
          .ba            (lane_ba[s]),
          .stalled       (stalled[s][r]),
          .debt          (debt[s][r]),
          .urgent        (urgent_q[s][r]),
          .pullin        (pullin_q[s][r])
      );

      tq_ref_raa u_raa (
          .clk      (clk),
          .rst_n    (rst_n),
          .raaimt   (cfg_if.cfg.raaimt),
          .raammt   (cfg_if.cfg.raammt),
          .ref_dec  (cfg_if.cfg.raa_ref_dec),
          .hot_level(rh_if.hot_level),
          .act      (act[s][r]),
          .ref_ab   (ref_ab[s][r]),
          .ref_sb   (ref_sb[s][r]),
          .rfm_ab   (rfm_ab[s][r]),
          .rfm_sb   (rfm_sb[s][r]),
          .bank     (lane_bank[s]),
          .count    (raa_count[s][r]),
          .act_block(act_block_q[s][r]),
          .rfm_req  (rfm_req_q[s][r]),
          .hot      (hot_q[s][r]),
          .mmt_reach(mmt_reach_q[s][r]),
          .mmt_bank (mmt_bank_q[s][r])
      );
    end
  end

  // OUTPUTS
  // The synchronous reset loads the flops only at the end of the first reset cycle, so rst_n
  // also forces the outputs to 0 for the whole reset.
  // Only an urgent rank is exempt. The pull-in request is a hint alone.
  assign ref_if.col_exempt = rst_n ? urgent_q : '0;
  assign ref_if.act_block  = rst_n ? act_block_q : '0;
  assign ref_if.pullin     = rst_n ? pullin_q : '0;
  assign ref_if.urgent     = rst_n ? urgent_q : '0;
  assign ref_if.rfm_req    = rst_n ? rfm_req_q : '0;
  assign ref_if.hot        = rst_n ? hot_q : '0;
  assign ref_if.mmt_reach  = rst_n ? mmt_reach_q : '0;
  assign ref_if.mmt_bank   = rst_n ? mmt_bank_q : '0;

  // The rest of the input interfaces is used by other units
  logic unused_inputs;
  assign unused_inputs = ^{cfg_if.commit, cfg_if.bucket_end, cfg_if.window_end,
                           cfg_if.period_end, cfg_if.bucket, issue_if.outcome, issue_if.offered,
                           issue_if.withheld, issue_if.charged, telem_if.pwr_valid,
                           telem_if.pwr_mw, telem_if.pwr_src, telem_if.src_switch,
                           telem_if.temp_valid, telem_if.temp, telem_if.pt_reject,
                           telem_if.tt_reject, telem_if.fallback};

endmodule
