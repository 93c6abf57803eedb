// Bound checks of the refresh guard: debt steps, request flags, RAA flags and the hot mask.
module tq_ref_guard_chk
  import tq_pkg::*;
#(
    parameter int unsigned DEBT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [REF_LIMIT_W-1:0] postpone_limit,
    input logic [REF_LIMIT_W-1:0] pullin_limit,
    input logic [TIMEOUT_W-1:0] pullin_timeout,
    input logic [RAA_W-1:0] raaimt,
    input logic [RAA_W-1:0] raammt,
    input logic [RAA_W-1:0] hot_level,
    input issue_t [NUM_SUBCH-1:0][NUM_PASS-1:0] lane,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] stalled,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][DEBT_W-1:0] debt,  // signed
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0][RAA_W-1:0] raa_count,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] col_exempt,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] act_block,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] pullin,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] urgent,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] rfm_req,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] hot,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] mmt_reach,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][BANK_W-1:0] mmt_bank
);

  localparam int unsigned LENGTH_W = TIMEOUT_W + 1;

  // Failures are counted for testbenches that run on past the first one
  int unsigned failures = 0;

  // HISTORY
  // The first cycle after reset shows the reset configuration, so checks that compare two
  // configurations wait for the second.
  logic was_running;  // rst_n was high in the previous cycle too
  logic ran_twice;  // and in the one before

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_running <= 1'b0;
      ran_twice   <= 1'b0;
    end else begin
      was_running <= 1'b1;
      ran_twice   <= was_running;
    end
  end

  // PASSES PER RANK
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                paid_class;  // REFab or REFsb
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] covered;  // by a refresh or RFM

  always_comb begin
    paid_class = '0;
    covered    = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        if (lane[s][l].valid) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (lane[s][l].cls inside {CLS_REF_AB, CLS_RFM_AB} ||
                (lane[s][l].cls inside {CLS_REF_SB, CLS_RFM_SB} && BA_W'(b) == lane[s][l].ba))
              covered[s][lane[s][l].rank][b] = 1'b1;
          end
          if (lane[s][l].cls inside {CLS_REF_AB, CLS_REF_SB}) paid_class[s][lane[s][l].rank] = 1'b1;
        end
      end
    end
  end

  // PULL-IN RUN LENGTH
  // A run may last as long as the longest PULLIN_TIMEOUT seen while it ran.
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][LENGTH_W-1:0] run_length;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][LENGTH_W-1:0] run_limit;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!rst_n || !pullin[s][r]) begin
          run_length[s][r] <= '0;
          run_limit[s][r]  <= LENGTH_W'(pullin_timeout);
        end else begin
          run_length[s][r] <= run_length[s][r] + 1'b1;
          if (LENGTH_W'(pullin_timeout) > run_limit[s][r])
            run_limit[s][r] <= LENGTH_W'(pullin_timeout);
        end
      end
    end
  end

  // LAST CYCLE
  logic [REF_LIMIT_W-1:0] postpone_before;
  logic [REF_LIMIT_W-1:0] postpone_twice;  // two cycles back
  logic [REF_LIMIT_W-1:0] pullin_limit_before;
  logic [RAA_W-1:0] raaimt_before;
  logic [RAA_W-1:0] raammt_before;
  logic [RAA_W-1:0] raammt_twice;
  logic [RAA_W-1:0] hot_level_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] urgent_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] pullin_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] stalled_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] paid_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][DEBT_W-1:0] debt_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] block_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] covered_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] covered_twice;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0][RAA_W-1:0] count_before;

  always_ff @(posedge clk) begin
    postpone_before     <= postpone_limit;
    postpone_twice      <= postpone_before;
    pullin_limit_before <= pullin_limit;
    raaimt_before       <= raaimt;
    raammt_before       <= raammt;
    raammt_twice        <= raammt_before;
    hot_level_before    <= hot_level;
    urgent_before       <= urgent;
    pullin_before       <= pullin;
    stalled_before      <= stalled;
    paid_before         <= paid_class;
    debt_before         <= debt;
    block_before        <= act_block;
    covered_before      <= covered;
    covered_twice       <= covered_before;
    count_before        <= raa_count;
  end

  // OUTPUTS IN RESET
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> (col_exempt == '0 && act_block == '0 && pullin == '0 && urgent == '0 &&
                rfm_req == '0 && hot == '0 && mmt_reach == '0 && mmt_bank == '0))
  else begin
    failures++;
    $error("refresh guard output not 0 in reset");
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      logic signed [   DEBT_W-1:0] owed;
      logic signed [   DEBT_W-1:0] owed_before;
      logic signed [   DEBT_W-1:0] postpone_level;
      logic signed [   DEBT_W-1:0] floor_level;
      logic                        urgent_fell;
      logic                        pullin_rose;
      logic                        blocks_match;
      logic                        request_match;
      logic                        hot_match;
      logic                        counts_steady;
      logic        [NUM_BANKS-1:0] block_rise;
      logic        [   BANK_W-1:0] rise_bank;

      assign owed           = debt[s][r];
      assign owed_before    = debt_before[s][r];
      assign postpone_level = $signed({1'b0, postpone_before});
      assign floor_level    = -$signed({1'b0, pullin_limit_before});
      assign urgent_fell    = was_running && urgent_before[s][r] && !urgent[s][r];
      assign pullin_rose    = was_running && !pullin_before[s][r] && pullin[s][r];
      assign blocks_match   = act_block[s][r] == at_level(count_before[s][r], raammt_before);
      assign request_match  = rfm_req[s][r] == |at_level(count_before[s][r], raaimt_before);
      assign hot_match      = hot[s][r] == at_level(count_before[s][r], hot_level_before);
      assign block_rise     = act_block[s][r] & ~block_before[s][r];
      assign rise_bank      = lowest_bank(block_rise);
      assign counts_steady  = counts_step(raa_count[s][r], count_before[s][r]);

      // REQUEST FLAGS
      // The pull-in request exempts nothing
      a_exempt_is_urgent :
      assert property (@(posedge clk) disable iff (!rst_n) col_exempt[s][r] == urgent[s][r])
      else begin
        failures++;
        $error("subchannel %0d rank %0d: col_exempt is not urgent", s, r);
      end

      a_urgent_level :
      assert property (@(posedge clk) disable iff (!rst_n)
        was_running |-> urgent[s][r] == (owed >= postpone_level))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: urgent does not match debt %0d", s, r, owed);
      end

      a_urgent_until_paid :
      assert property (@(posedge clk) disable iff (!rst_n)
        (ran_twice && urgent_fell) |-> (paid_before[s][r] || postpone_before != postpone_twice))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: urgent dropped with no refresh", s, r);
      end

      a_pullin_raised_on_stall :
      assert property (@(posedge clk) disable iff (!rst_n)
        pullin_rose |-> (stalled_before[s][r] && owed_before > 0))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: pull-in raised with no stall or no debt", s, r);
      end

      a_pullin_times_out :
      assert property (@(posedge clk) disable iff (!rst_n) run_length[s][r] <= run_limit[s][r])
      else begin
        failures++;
        $error("subchannel %0d rank %0d: pull-in held past PULLIN_TIMEOUT", s, r);
      end

      // DEBT STEPS
      a_debt_rises_by_one :
      assert property (@(posedge clk) disable iff (!rst_n) was_running |-> owed <= owed_before + 1)
      else begin
        failures++;
        $error("subchannel %0d rank %0d: debt rose by more than one", s, r);
      end

      a_debt_floor :
      assert property (@(posedge clk) disable iff (!rst_n)
        (was_running && owed < owed_before) |-> (owed >= floor_level && paid_before[s][r]))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: debt fell below -PULLIN or with no refresh", s, r);
      end

      // RAA FLAGS
      // Every flag in a cycle follows the count and the setting of the cycle before.
      a_block_level :
      assert property (@(posedge clk) disable iff (!rst_n) was_running |-> blocks_match)
      else begin
        failures++;
        $error("subchannel %0d rank %0d: act_block does not match the counts", s, r);
      end

      a_request_level :
      assert property (@(posedge clk) disable iff (!rst_n) was_running |-> request_match)
      else begin
        failures++;
        $error("subchannel %0d rank %0d: rfm_req does not match the counts", s, r);
      end

      a_hot_level :
      assert property (@(posedge clk) disable iff (!rst_n) was_running |-> hot_match)
      else begin
        failures++;
        $error("subchannel %0d rank %0d: hot mask does not match the counts", s, r);
      end

      // A block falls two cycles after the pass that lowers the count
      a_block_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        (ran_twice && raammt_before <= raammt_twice) |->
          (block_before[s][r] & ~covered_twice[s][r] & ~act_block[s][r]) == '0)
      else begin
        failures++;
        $error("subchannel %0d rank %0d: bank unblocked with no refresh or RFM", s, r);
      end

      a_request_with_block :
      assert property (@(posedge clk) disable iff (!rst_n)
        (was_running && raaimt_before <= raammt_before && act_block[s][r] != '0) |->
          rfm_req[s][r])
      else begin
        failures++;
        $error("subchannel %0d rank %0d: bank blocked with no RFM request", s, r);
      end

      a_reach_pulse :
      assert property (@(posedge clk) disable iff (!rst_n)
        was_running |-> (mmt_reach[s][r] == (block_rise != '0) && mmt_bank[s][r] == rise_bank))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: mmt_reach %0d bank %0d for rising blocks %h", s, r,
               mmt_reach[s][r], mmt_bank[s][r], block_rise);
      end

      a_reach_after_reset :
      assert property (@(posedge clk) disable iff (!rst_n)
        !was_running |-> (mmt_reach[s][r] == 1'b0 && mmt_bank[s][r] == '0))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: mmt_reach in the first cycle after reset", s, r);
      end

      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n) was_running |-> counts_steady)
      else begin
        failures++;
        $error("subchannel %0d rank %0d: a count rose by more than one", s, r);
      end
    end
  end

  function automatic logic counts_step(input logic [NUM_BANKS-1:0][RAA_W-1:0] counts,
                                       input logic [NUM_BANKS-1:0][RAA_W-1:0] previous);
    counts_step = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if ({1'b0, counts[b]} > {1'b0, previous[b]} + 1'b1) counts_step = 1'b0;
    end
  endfunction

  function automatic logic [NUM_BANKS-1:0] at_level(input logic [NUM_BANKS-1:0][RAA_W-1:0] counts,
                                                    input logic [RAA_W-1:0] level);
    for (int b = 0; b < NUM_BANKS; b++) at_level[b] = counts[b] >= level;
  endfunction

  function automatic logic [BANK_W-1:0] lowest_bank(input logic [NUM_BANKS-1:0] banks);
    lowest_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (banks[b]) lowest_bank = BANK_W'(b);
    end
  endfunction

endmodule
