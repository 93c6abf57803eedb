// Formal harness of tq_faw_track under an abstract gate that may issue any permitted activate.
module tq_formal_faw
  import tq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free issue bus
    input logic [NUM_SUBCH-1:0][NUM_PASS-1:0] lane_valid,
    input logic [NUM_SUBCH-1:0][NUM_PASS-1:0] lane_act,
    input logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] lane_rank,
    input logic [NUM_SUBCH-1:0][NUM_PASS-1:0][BG_W-1:0] lane_bg,
    input logic [NUM_SUBCH-1:0][NUM_PASS-1:0][BA_W-1:0] lane_ba,
    input logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] lane_slot,
    input cmd_class_e [NUM_SUBCH-1:0][NUM_PASS-1:0] lane_other,  // class when not an activate

    // Free timebase and commits
    input logic bucket_end,
    input logic window_end,
    input logic period_end,
    input logic commit_request,
    input cfg_t commit_value
);

  localparam int unsigned FAW_DEPTH = 4;
  localparam int unsigned REM_W = DIST_W + 1;
  localparam int unsigned AGE_W = REM_W;
  localparam int unsigned GAP_W = REM_W;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Reset stands for four activates at slot 0 of offer 1 with every timing at 255. Offer 1 is
  // decided two cycles after reset, so the entries start at age 0 with a gap of 255 + 16.
  localparam logic [GAP_W-1:0] RESET_GAP = GAP_W'(255 + 2 * NUM_SLOTS);

  // UNIT
  tq_cfg_if cfg_if ();
  tq_issue_if issue_if ();
  tq_faw_if faw_if ();

  tq_formal_cfg u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .bucket_end    (bucket_end),
      .window_end    (window_end),
      .period_end    (period_end),
      .commit_request(commit_request),
      .commit_value  (commit_value),
      .started       (),
      .bucket_age    (),
      .cfg_if        (cfg_if)
  );

  tq_formal_issue u_issue (
      .lane_valid (lane_valid),
      .lane_act   (lane_act),
      .lane_other (lane_other),
      .lane_rank  (lane_rank),
      .lane_bg    (lane_bg),
      .lane_ba    (lane_ba),
      .lane_slot  (lane_slot),
      .lane_forced('0),
      .lane_tenant('0),
      .stalled    ('0),
      .hot_pass   ('0),
      .issue_if   (issue_if)
  );

  tq_faw_track u_faw (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_if  (cfg_if),
      .issue_if(issue_if),
      .faw_if  (faw_if)
  );

  // ABSTRACT GATE
  // An activate goes only at or after the first slot the tracker permits, one per rank and cycle.
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0] act;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        act[s][l] = rst_n && lane_valid[s][l] && lane_act[s][l];
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int g = 0; g < NUM_BG; g++) begin
            if (act[s][l] && lane_rank[s][l] == RANK_W'(r) && lane_bg[s][l] == BG_W'(g))
              assume ({1'b0, lane_slot[s][l]} >= faw_if.first_slot[s][r][g]);
          end
        end
        if (lane_valid[s][l] && !lane_act[s][l]) assume (lane_other[s][l] != CLS_ACT);
      end
      assume (!(act[s][0] && act[s][1] && lane_rank[s][0] == lane_rank[s][1]));
    end
  end

  // HISTORY
  // Age in DRAM clocks from each activate to slot 0 of this cycle's decision, with the gap in force
  // when it passed, so a commit does not rescale a distance already running. Ages saturate above
  // every gap.
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][FAW_DEPTH-1:0][AGE_W-1:0] faw_age;  // oldest first
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][FAW_DEPTH-1:0][GAP_W-1:0] faw_gap;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][    AGE_W-1:0]            rrds_age;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][    GAP_W-1:0]            rrds_gap;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][   NUM_BG-1:0][AGE_W-1:0] rrdl_age;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][   NUM_BG-1:0][GAP_W-1:0] rrdl_gap;

  function automatic logic [AGE_W-1:0] grow(input logic [AGE_W-1:0] age);
    return (age > AGE_MAX - AGE_W'(NUM_SLOTS)) ? AGE_MAX : age + AGE_W'(NUM_SLOTS);
  endfunction

  // Lane of each rank's activate, taken apart with constant indices only
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]             hit;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][ AGE_W-1:0] hit_age;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BG-1:0] hit_bg;

  always_comb begin
    hit     = '0;
    hit_age = '0;
    hit_bg  = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int l = 0; l < NUM_PASS; l++) begin
          if (act[s][l] && lane_rank[s][l] == RANK_W'(r)) begin
            hit[s][r]     = 1'b1;
            hit_age[s][r] = AGE_W'(NUM_SLOTS) - AGE_W'(lane_slot[s][l]);
            for (int g = 0; g < NUM_BG; g++) hit_bg[s][r][g] = lane_bg[s][l] == BG_W'(g);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      faw_age  <= '0;
      rrds_age <= '0;
      rrdl_age <= '0;
      faw_gap  <= {(NUM_SUBCH * NUM_RANKS * FAW_DEPTH) {RESET_GAP}};
      rrds_gap <= {(NUM_SUBCH * NUM_RANKS) {RESET_GAP}};
      rrdl_gap <= {(NUM_SUBCH * NUM_RANKS * NUM_BG) {RESET_GAP}};
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (hit[s][r]) begin
            for (int e = 0; e + 1 < FAW_DEPTH; e++) begin
              faw_age[s][r][e] <= grow(faw_age[s][r][e+1]);
              faw_gap[s][r][e] <= faw_gap[s][r][e+1];
            end
            faw_age[s][r][FAW_DEPTH-1] <= hit_age[s][r];
            faw_gap[s][r][FAW_DEPTH-1] <= GAP_W'(cfg_if.cfg.tfaw);
            rrds_age[s][r]             <= hit_age[s][r];
            rrds_gap[s][r]             <= GAP_W'(cfg_if.cfg.trrd_s);
          end else begin
            for (int e = 0; e < FAW_DEPTH; e++) faw_age[s][r][e] <= grow(faw_age[s][r][e]);
            rrds_age[s][r] <= grow(rrds_age[s][r]);
          end

          for (int g = 0; g < NUM_BG; g++) begin
            if (hit[s][r] && hit_bg[s][r][g]) begin
              rrdl_age[s][r][g] <= hit_age[s][r];
              rrdl_gap[s][r][g] <= GAP_W'(cfg_if.cfg.trrd_l);
            end else begin
              rrdl_age[s][r][g] <= grow(rrdl_age[s][r][g]);
            end
          end
        end
      end
    end
  end

  // DISTANCE LEFT
  // From slot 0 of this cycle's decision to the end of the gap an earlier activate started, in
  // DRAM clocks. An activate keeps the gap when it goes at or after the slot this gives.
  function automatic logic [REM_W-1:0] left(input logic [AGE_W-1:0] age,
                                            input logic [GAP_W-1:0] gap);
    return (REM_W'(gap) > REM_W'(age)) ? REM_W'(gap) - REM_W'(age) : '0;
  endfunction

  function automatic logic kept(input logic [AGE_W-1:0] age, input logic [GAP_W-1:0] gap,
                                input logic [SLOT_W-1:0] slot);
    return left(age, gap) <= REM_W'(slot);
  endfunction

  // PROPERTIES AND INDUCTION LEMMAS
  // A fifth activate keeps tFAW from the fourth-latest, tRRD_S from the rank's latest and tRRD_L
  // from the latest of its bank group, each as it was when that activate passed. The lemmas say
  // that each tracker distance is exactly what the history leaves. The first slots are formed
  // from the distances in one cycle, so they need no lemma of their own.
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      always_comb begin
        for (int l = 0; l < NUM_PASS; l++) begin
          if (act[s][l] && lane_rank[s][l] == RANK_W'(r)) begin
            assert (kept(faw_age[s][r][0], faw_gap[s][r][0], lane_slot[s][l]));
            assert (kept(rrds_age[s][r], rrds_gap[s][r], lane_slot[s][l]));
            for (int g = 0; g < NUM_BG; g++) begin
              if (lane_bg[s][l] == BG_W'(g))
                assert (kept(rrdl_age[s][r][g], rrdl_gap[s][r][g], lane_slot[s][l]));
            end
          end
        end

        if (rst_n) begin
          for (int e = 0; e < FAW_DEPTH; e++) begin
            assert (u_faw.g_subch[s].g_rank[r].u_rank.faw_q[e] ==
                    left(faw_age[s][r][e], faw_gap[s][r][e]));
          end
          assert (u_faw.g_subch[s].g_rank[r].u_rank.rrds_q == left(rrds_age[s][r], rrds_gap[s][r]));
          for (int g = 0; g < NUM_BG; g++) begin
            assert (u_faw.g_subch[s].g_rank[r].u_rank.rrdl_q[g] ==
                    left(rrdl_age[s][r][g], rrdl_gap[s][r][g]));
          end
        end
      end
    end
  end

endmodule
