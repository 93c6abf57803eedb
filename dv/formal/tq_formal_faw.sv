// Formal harness of tq_faw_track under an abstract gate that may issue any permitted activate.
module tq_formal_faw
  import tq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free issue bus, ranks 0 and 1 only
    input logic   [NUM_SUBCH-1:0][NUM_PASS-1:0]             lane_valid,
    input logic   [NUM_SUBCH-1:0][NUM_PASS-1:0]             lane_act,
    input logic   [NUM_SUBCH-1:0][NUM_PASS-1:0]             lane_rank,
    input logic   [NUM_SUBCH-1:0][NUM_PASS-1:0][  BG_W-1:0] lane_bg,
    input logic   [NUM_SUBCH-1:0][NUM_PASS-1:0][  BA_W-1:0] lane_ba,
    input logic   [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] lane_slot,
    input cmd_class_e [NUM_SUBCH-1:0][NUM_PASS-1:0]         lane_other  // class when not an activate
);

  // SMALL WINDOWS
  localparam logic [DIST_W-1:0] TFAW = 40;
  localparam logic [DIST_W-1:0] TRRD_S = 8;
  localparam logic [DIST_W-1:0] TRRD_L = 12;

  localparam int unsigned FAW_DEPTH = 4;
  localparam int unsigned FORMAL_RANKS = 2;
  localparam int unsigned AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // The reset state stands for activates at time 0 with every timing at 255. Decision cycle d
  // (0 is the first with rst_n high) holds offer d - 1, whose slot k is at 8 * (d - 2) + k.
  localparam int unsigned RESET_DUE = 255;
  localparam int unsigned FIRST_TIME_CYCLE = 2;
  localparam int unsigned CYCLE_MAX = (RESET_DUE / NUM_SLOTS) + FIRST_TIME_CYCLE + 1;
  localparam int unsigned CYCLE_W = $clog2(CYCLE_MAX + 1);

  // INITIAL RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // UNIT
  tq_cfg_if cfg_if ();
  tq_issue_if issue_if ();
  tq_faw_if faw_if ();

  always_comb begin
    cfg_if.cfg        = '0;
    cfg_if.cfg.tfaw   = TFAW;
    cfg_if.cfg.trrd_s = TRRD_S;
    cfg_if.cfg.trrd_l = TRRD_L;
    cfg_if.commit     = 1'b0;
    cfg_if.bucket_end = 1'b0;
    cfg_if.window_end = 1'b0;
    cfg_if.period_end = 1'b0;
    cfg_if.bucket     = '0;

    issue_if.outcome  = '0;
    issue_if.stalled  = '0;
    issue_if.offered  = '0;
    issue_if.withheld = '0;
    issue_if.charged  = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        issue_if.lane[s][l]        = '0;
        issue_if.lane[s][l].valid  = lane_valid[s][l];
        issue_if.lane[s][l].cls    = lane_act[s][l] ? CLS_ACT : lane_other[s][l];
        issue_if.lane[s][l].rank   = {1'b0, lane_rank[s][l]};
        issue_if.lane[s][l].bg     = lane_bg[s][l];
        issue_if.lane[s][l].ba     = lane_ba[s][l];
        issue_if.lane[s][l].slot   = lane_slot[s][l];
        issue_if.lane[s][l].index  = CAND_W'(l);
      end
    end
  end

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
        if (act[s][l]) begin
          assume ({1'b0, lane_slot[s][l]} >=
                  faw_if.first_slot[s][{1'b0, lane_rank[s][l]}][lane_bg[s][l]]);
        end
        if (lane_valid[s][l] && !lane_act[s][l]) assume (lane_other[s][l] != CLS_ACT);
      end
      assume (!(act[s][0] && act[s][1] && lane_rank[s][0] == lane_rank[s][1]));
    end
  end

  // HISTORY
  // Ages are DRAM clocks from each activate to slot 0 of this cycle's decision, saturating.
  logic [CYCLE_W-1:0] cycle;
  logic [NUM_SUBCH-1:0][FORMAL_RANKS-1:0][FAW_DEPTH-1:0][AGE_W-1:0] faw_age;  // oldest first
  logic [NUM_SUBCH-1:0][FORMAL_RANKS-1:0][NUM_BG-1:0][AGE_W-1:0] bg_age;

  function automatic logic [AGE_W-1:0] grow(input logic [AGE_W-1:0] age);
    return (age > AGE_MAX - AGE_W'(NUM_SLOTS)) ? AGE_MAX : age + AGE_W'(NUM_SLOTS);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle   <= '0;
      faw_age <= '1;
      bg_age  <= '1;
    end else begin
      if (cycle < CYCLE_W'(CYCLE_MAX)) cycle <= cycle + 1'b1;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < FORMAL_RANKS; r++) begin
          logic hit;
          logic [SLOT_W-1:0] slot;
          logic [BG_W-1:0] bg;
          hit  = 1'b0;
          slot = '0;
          bg   = '0;
          for (int l = 0; l < NUM_PASS; l++) begin
            if (act[s][l] && lane_rank[s][l] == 1'(r)) begin
              hit  = 1'b1;
              slot = lane_slot[s][l];
              bg   = lane_bg[s][l];
            end
          end
          for (int e = 0; e < FAW_DEPTH; e++) faw_age[s][r][e] <= grow(faw_age[s][r][e]);
          for (int g = 0; g < NUM_BG; g++) bg_age[s][r][g] <= grow(bg_age[s][r][g]);
          if (hit) begin
            for (int e = 0; e + 1 < FAW_DEPTH; e++) faw_age[s][r][e] <= grow(faw_age[s][r][e+1]);
            faw_age[s][r][FAW_DEPTH-1] <= AGE_W'(NUM_SLOTS) - AGE_W'(slot);
            bg_age[s][r][bg] <= AGE_W'(NUM_SLOTS) - AGE_W'(slot);
          end
        end
      end
    end
  end

  // PROPERTIES
  // A fifth activate keeps tFAW from the fourth-latest, tRRD_S from the rank's latest and tRRD_L
  // from the latest of its bank group. None is legal before time 255 after reset.
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        if (act[s][l]) begin
          assert (32'(faw_age[s][lane_rank[s][l]][0]) + 32'(lane_slot[s][l]) >= 32'(TFAW));
          assert (32'(faw_age[s][lane_rank[s][l]][FAW_DEPTH-1]) + 32'(lane_slot[s][l]) >=
                  32'(TRRD_S));
          assert (32'(bg_age[s][lane_rank[s][l]][lane_bg[s][l]]) + 32'(lane_slot[s][l]) >=
                  32'(TRRD_L));
          assert (NUM_SLOTS * 32'(cycle) + 32'(lane_slot[s][l]) >=
                  NUM_SLOTS * FIRST_TIME_CYCLE + RESET_DUE);
        end
      end
    end
  end

  // INDUCTION LEMMAS
  // The tracker's distances are never shorter than the history asks for. Without these the
  // induction would have to run past the whole reset distance of 34 cycles.
  localparam int unsigned REM_W = DIST_W + 1;
  localparam int unsigned RESET_REM = RESET_DUE + NUM_SLOTS * FIRST_TIME_CYCLE;

  function automatic logic [REM_W-1:0] need(input logic [DIST_W-1:0] gap,
                                            input logic [AGE_W-1:0] age,
                                            input logic [REM_W-1:0] floor_need);
    logic [REM_W-1:0] after;
    after = (REM_W'(age) < REM_W'(gap)) ? REM_W'(gap) - REM_W'(age) : '0;
    return (after > floor_need) ? after : floor_need;
  endfunction

  function automatic logic [FIRST_SLOT_W-1:0] clip(input logic [REM_W-1:0] rem);
    return (rem > REM_W'(NUM_SLOTS)) ? FIRST_SLOT_W'(NUM_SLOTS) : rem[FIRST_SLOT_W-1:0];
  endfunction

  logic [REM_W-1:0] reset_need;

  assign reset_need = (cycle < CYCLE_W'(CYCLE_MAX)) ?
      REM_W'(RESET_REM - NUM_SLOTS * 32'(cycle)) : '0;

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < FORMAL_RANKS; r++) begin : g_rank
      logic [FAW_DEPTH-1:0][REM_W-1:0] faw_need;
      logic [REM_W-1:0] rrds_need;
      logic [NUM_BG-1:0][REM_W-1:0] rrdl_need;

      always_comb begin
        for (int e = 0; e < FAW_DEPTH; e++) faw_need[e] = need(TFAW, faw_age[s][r][e], reset_need);
        rrds_need = need(TRRD_S, faw_age[s][r][FAW_DEPTH-1], reset_need);
        for (int g = 0; g < NUM_BG; g++) rrdl_need[g] = need(TRRD_L, bg_age[s][r][g], reset_need);

        if (rst_n) begin
          for (int e = 0; e < FAW_DEPTH; e++)
            assert (u_faw.g_subch[s].g_rank[r].u_rank.faw_q[e] >= faw_need[e]);
          assert (u_faw.g_subch[s].g_rank[r].u_rank.rrds_q >= rrds_need);
          for (int g = 0; g < NUM_BG; g++) begin
            assert (u_faw.g_subch[s].g_rank[r].u_rank.rrdl_q[g] >= rrdl_need[g]);
            assert (u_faw.g_subch[s].g_rank[r].u_rank.first_q[g] >= clip(faw_need[0]));
            assert (u_faw.g_subch[s].g_rank[r].u_rank.first_q[g] >= clip(rrds_need));
            assert (u_faw.g_subch[s].g_rank[r].u_rank.first_q[g] >= clip(rrdl_need[g]));
          end
        end
      end
    end
  end

endmodule
