// Hot-activate bound per rank through the shadow bucket of the formal proof, with drawn starts.
module tq_formal_props_rh
  import tq_pkg::*;
#(
    parameter int unsigned MONITORS = 4  // open intervals per rank
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic        [RH_BURST_W-1:0]                                     burst,     // RH_BURST
    input logic        [ NUM_SUBCH-1:0][NUM_RANKS-1:0]                      hot_pass,
    input logic        [ NUM_SUBCH-1:0][NUM_RANKS-1:0]                      permit,
    input logic                                                             in_force,
    input logic        [  RH_GAP_W-1:0]                                     gap,
    input logic signed [ NUM_SUBCH-1:0][NUM_RANKS-1:0][RH_TOKEN_W-1:0]      tokens,
    input logic        [  RH_GAP_W-1:0]                                     count      // refill timer
);

  localparam int SLACK_MAX = 1 << RH_BURST_W;
  localparam int LENGTH_MAX = 1 << 20;  // the claim as written is checked below this length

  // Failures are counted for testbenches that run on past the first one
  int unsigned failures = 0;

  // STARTS
  // The proof takes a free start. Here a rank's monitor opens on a draw of an LFSR, in a cycle in
  // force, and an open one is sometimes restarted, so the starts spread over long runs.
  logic [15:0] lfsr;
  int          burst_q;

  always_ff @(posedge clk) begin
    if (!rst_n) lfsr <= 16'hACE1;
    else lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    burst_q <= int'(burst);
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      for (genvar m = 0; m < MONITORS; m++) begin : g_monitor
        localparam int unsigned DRAW = (m * 5 + s * NUM_RANKS + r) % 16;

        // SHADOW BUCKET
        logic armed_q;
        int   slack_q;
        int   burst_max_q;
        int   gap_min_q;
        int   tick_count_q;
        int   length_q;
        int   ticks_q;
        int   passes_q;

        logic opening;
        logic running;
        logic counted;
        int   burst_max;
        int   gap_min;
        int   budget;
        logic tick;
        int   slack_next;
        int   length;
        int   ticks;
        int   passes;

        logic bound_wrong;
        logic claim_wrong;
        logic cover_wrong;
        logic lemma_wrong;

        always_comb begin
          opening = rst_n && in_force && lfsr[3:0] == 4'(DRAW) &&
              (!armed_q || lfsr[11:4] == 8'h00);
          running = opening || (rst_n && armed_q && in_force);
          counted = hot_pass[s][r] && permit[s][r] && in_force;
          burst_max = opening ? burst_q : burst_max_q;
          if (int'(burst) > burst_max) burst_max = int'(burst);
          gap_min = (!opening && gap_min_q < int'(gap)) ? gap_min_q : int'(gap);
          budget = opening ? burst_max : slack_q + burst_max - burst_max_q;
          tick = opening || tick_count_q + 1 >= gap_min;
          slack_next = budget + int'(tick) - int'(counted);
          if (slack_next > SLACK_MAX) slack_next = SLACK_MAX;
          length = opening ? 0 : length_q;
          ticks = opening ? 0 : ticks_q;
          passes = (opening ? 0 : passes_q) + int'(counted);

          bound_wrong = running && budget < int'(counted);
          claim_wrong = running && length < LENGTH_MAX && passes > burst_max &&
              (longint'(passes) - longint'(burst_max) - 1) * longint'(gap_min) >= longint'(length);

          // The shadow bucket holds the unit's bucket, one more unless its tick is no later, and
          // no more than Bmax + ticks - P. The ticks are at least Gmin apart.
          cover_wrong = rst_n && armed_q && !(slack_q > int'(signed'(tokens[s][r])) ||
              (slack_q == int'(signed'(tokens[s][r])) && tick_count_q >= int'(count)));
          lemma_wrong = rst_n && armed_q && length_q < LENGTH_MAX &&
              (slack_q > burst_max_q + ticks_q - passes_q || ticks_q == 0 ||
               (longint'(ticks_q) - 1) * longint'(gap_min_q) + longint'(tick_count_q) >=
               longint'(length_q));
        end

        always_ff @(posedge clk) begin
          armed_q      <= running;
          slack_q      <= slack_next;
          burst_max_q  <= burst_max;
          gap_min_q    <= gap_min;
          tick_count_q <= tick ? 0 : tick_count_q + 1;
          length_q     <= length + 1;
          ticks_q      <= ticks + int'(tick);
          passes_q     <= passes;
        end

        // ASSERTIONS
        a_rh_bound :
        assert property (@(posedge clk) disable iff (!rst_n) !bound_wrong)
        else begin
          failures++;
          $error("rank %0d.%0d: counted charge with the shadow bucket at %0d", s, r, budget);
        end

        a_rh_claim :
        assert property (@(posedge clk) disable iff (!rst_n) !claim_wrong)
        else begin
          failures++;
          $error("rank %0d.%0d: %0d charges in %0d cycles, RH_BURST %0d, gap %0d", s, r, passes,
                 length + 1, burst_max, gap_min);
        end

        a_rh_cover :
        assert property (@(posedge clk) disable iff (!rst_n) !cover_wrong)
        else begin
          failures++;
          $error("rank %0d.%0d: shadow bucket %0d below the bucket %0d", s, r, slack_q,
                 signed'(tokens[s][r]));
        end

        a_rh_lemma :
        assert property (@(posedge clk) disable iff (!rst_n) !lemma_wrong)
        else begin
          failures++;
          $error("rank %0d.%0d: shadow bucket %0d, %0d ticks, %0d charges in %0d cycles", s, r,
                 slack_q, ticks_q, passes_q, length_q);
        end
      end
    end
  end

endmodule
