// Activate spacing on the issue bus: tFAW, tRRD_S and tRRD_L per rank, as in the formal proof.
module tq_formal_props_faw
  import tq_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic   [   DIST_W-1:0]                 tfaw,
    input logic   [   DIST_W-1:0]                 trrd_s,
    input logic   [   DIST_W-1:0]                 trrd_l,
    input issue_t [NUM_SUBCH-1:0][NUM_PASS-1:0]   lane
);

  localparam int unsigned FAW_DEPTH = 4;
  localparam int unsigned AGE_W = DIST_W + 2;
  localparam int unsigned GAP_W = DIST_W + 1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Reset stands for four activates at slot 0 of offer 1 with every timing at 255. Offer 1 is
  // decided two cycles after reset, so the entries start at age 0 with a gap of 255 + 16.
  localparam logic [GAP_W-1:0] RESET_GAP = GAP_W'(255 + 2 * NUM_SLOTS);

  // Failures are counted for testbenches that run on past the first one
  int unsigned failures = 0;

  // HISTORY
  // Age in DRAM clocks from each activate to slot 0 of this cycle's decision, with the gap it
  // started under, so a commit does not rescale a distance already running.
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][FAW_DEPTH-1:0][AGE_W-1:0] faw_age;  // oldest first
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][FAW_DEPTH-1:0][GAP_W-1:0] faw_gap;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][AGE_W-1:0]                rrds_age;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][GAP_W-1:0]                rrds_gap;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BG-1:0][AGE_W-1:0]    rrdl_age;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BG-1:0][GAP_W-1:0]    rrdl_gap;

  function automatic logic [AGE_W-1:0] grow(input logic [AGE_W-1:0] age);
    return (age > AGE_MAX - AGE_W'(NUM_SLOTS)) ? AGE_MAX : age + AGE_W'(NUM_SLOTS);
  endfunction

  function automatic logic kept(input logic [AGE_W-1:0] age, input logic [GAP_W-1:0] gap,
                                input logic [SLOT_W-1:0] slot);
    return {1'b0, age} + (AGE_W + 1)'(slot) >= (AGE_W + 1)'(gap);
  endfunction

  logic [NUM_SUBCH-1:0][NUM_PASS-1:0] act;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) act[s][l] = lane[s][l].valid && lane[s][l].cls == CLS_ACT;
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
          for (int e = 0; e < FAW_DEPTH; e++) faw_age[s][r][e] <= grow(faw_age[s][r][e]);
          rrds_age[s][r] <= grow(rrds_age[s][r]);
          for (int g = 0; g < NUM_BG; g++) rrdl_age[s][r][g] <= grow(rrdl_age[s][r][g]);

          for (int l = 0; l < NUM_PASS; l++) begin
            if (act[s][l] && lane[s][l].rank == RANK_W'(r)) begin
              for (int e = 0; e + 1 < FAW_DEPTH; e++) begin
                faw_age[s][r][e] <= grow(faw_age[s][r][e+1]);
                faw_gap[s][r][e] <= faw_gap[s][r][e+1];
              end
              faw_age[s][r][FAW_DEPTH-1] <= AGE_W'(NUM_SLOTS) - AGE_W'(lane[s][l].slot);
              faw_gap[s][r][FAW_DEPTH-1] <= GAP_W'(tfaw);
              rrds_age[s][r] <= AGE_W'(NUM_SLOTS) - AGE_W'(lane[s][l].slot);
              rrds_gap[s][r] <= GAP_W'(trrd_s);
              rrdl_age[s][r][lane[s][l].bg] <= AGE_W'(NUM_SLOTS) - AGE_W'(lane[s][l].slot);
              rrdl_gap[s][r][lane[s][l].bg] <= GAP_W'(trrd_l);
            end
          end
        end
      end
    end
  end

  // ASSERTIONS
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar l = 0; l < NUM_PASS; l++) begin : g_lane
      logic [RANK_W-1:0] rank;
      logic [  BG_W-1:0] bg;
      logic [SLOT_W-1:0] slot;

      assign rank = lane[s][l].rank;
      assign bg   = lane[s][l].bg;
      assign slot = lane[s][l].slot;

      a_fifth_act_after_tfaw :
      assert property (@(posedge clk) disable iff (!rst_n)
        act[s][l] |-> kept(faw_age[s][rank][0], faw_gap[s][rank][0], slot))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: fifth activate inside tFAW", s, rank);
      end

      a_act_after_trrd_s :
      assert property (@(posedge clk) disable iff (!rst_n)
        act[s][l] |-> kept(rrds_age[s][rank], rrds_gap[s][rank], slot))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: activate inside tRRD_S", s, rank);
      end

      a_act_after_trrd_l :
      assert property (@(posedge clk) disable iff (!rst_n)
        act[s][l] |-> kept(rrdl_age[s][rank][bg], rrdl_gap[s][rank][bg], slot))
      else begin
        failures++;
        $error("subchannel %0d rank %0d bank group %0d: activate inside tRRD_L", s, rank, bg);
      end
    end

    a_one_act_per_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(act[s][0] && act[s][1] && lane[s][0].rank == lane[s][1].rank))
    else begin
      failures++;
      $error("subchannel %0d: two activates to one rank in one cycle", s);
    end
  end

endmodule
