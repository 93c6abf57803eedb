// Urgent refresh and its exemption until a refresh is paid, and the RAA flags one cycle late.
module tq_formal_props_ref
  import tq_pkg::*;
  import tq_csr_pkg::CFG_RESET;
#(
    parameter int unsigned DEBT_W = 5
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic   [REF_LIMIT_W-1:0]                                         postpone_limit,
    input logic   [      RAA_W-1:0]                                         raaimt,
    input logic   [      RAA_W-1:0]                                         raammt,
    input logic   [      RAA_W-1:0]                                         hot_level,
    input issue_t [  NUM_SUBCH-1:0][ NUM_PASS-1:0]                          lane,
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0][   DEBT_W-1:0]           debt,  // signed
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0]                          urgent,
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0]                          col_exempt,
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0][RAA_W-1:0] raa_count,
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]           act_block,
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0]                          rfm_req,
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]           hot,
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0]                          mmt_reach,
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0][   BANK_W-1:0]           mmt_bank
);

  localparam logic [RAA_W-1:0] COUNT_RESET = CFG_RESET.raammt;

  // Failures are counted for testbenches that run on past the first one
  int unsigned                                                  failures = 0;

  // REFRESH PAYMENTS
  // An REFab pays, and so does the REFsb that completes the set of four bank addresses.
  logic        [NUM_SUBCH-1:0][NUM_RANKS-1:0][BANKS_PER_BG-1:0] bank_set;
  logic        [NUM_SUBCH-1:0][NUM_RANKS-1:0][BANKS_PER_BG-1:0] bank_set_next;
  logic        [NUM_SUBCH-1:0][NUM_RANKS-1:0]                   paid;

  always_comb begin
    bank_set_next = bank_set;
    paid          = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        if (lane[s][l].valid && lane[s][l].cls == CLS_REF_AB) begin
          paid[s][lane[s][l].rank]          = 1'b1;
          bank_set_next[s][lane[s][l].rank] = '0;
        end else if (lane[s][l].valid && lane[s][l].cls == CLS_REF_SB) begin
          bank_set_next[s][lane[s][l].rank][lane[s][l].ba] = 1'b1;
          if (bank_set_next[s][lane[s][l].rank] == '1) begin
            paid[s][lane[s][l].rank]          = 1'b1;
            bank_set_next[s][lane[s][l].rank] = '0;
          end
        end
      end
    end
  end

  // ACTIVATES PER BANK
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] activated;

  always_comb begin
    activated = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        if (lane[s][l].valid && lane[s][l].cls == CLS_ACT)
          activated[s][lane[s][l].rank][{lane[s][l].bg, lane[s][l].ba}] = 1'b1;
      end
    end
  end

  // HISTORY
  // The first cycle after reset shows the reset configuration, so the checks start one later.
  logic                                  was_running;
  logic                                  ran_twice;
  logic [REF_LIMIT_W-1:0]                postpone_before;
  logic [REF_LIMIT_W-1:0]                postpone_twice;
  logic [  NUM_SUBCH-1:0][NUM_RANKS-1:0] urgent_before;
  logic [  NUM_SUBCH-1:0][NUM_RANKS-1:0] paid_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_running <= 1'b0;
      ran_twice   <= 1'b0;
      bank_set    <= '0;
    end else begin
      was_running <= 1'b1;
      ran_twice   <= was_running;
      bank_set    <= bank_set_next;
    end
    postpone_before <= postpone_limit;
    postpone_twice  <= postpone_before;
    urgent_before   <= urgent;
    paid_before     <= paid;
  end

  logic [RAA_W-1:0]                                              raaimt_before;
  logic [RAA_W-1:0]                                              raammt_before;
  logic [RAA_W-1:0]                                              hot_level_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0][RAA_W-1:0] count_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]            block_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]            activated_before;

  always_ff @(posedge clk) begin
    raaimt_before    <= raaimt;
    raammt_before    <= raammt;
    hot_level_before <= hot_level;
    count_before     <= raa_count;
    block_before     <= act_block;
    activated_before <= activated;
  end

  // ASSERTIONS
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      logic signed [DEBT_W-1:0] owed;
      logic signed [DEBT_W-1:0] postpone_level;

      assign owed           = debt[s][r];
      assign postpone_level = $signed({1'b0, postpone_before});

      a_urgent_at_postpone :
      assert property (@(posedge clk) disable iff (!rst_n)
        (was_running && owed >= postpone_level) |-> urgent[s][r])
      else begin
        failures++;
        $error("subchannel %0d rank %0d: debt %0d at POSTPONE and not urgent", s, r, owed);
      end

      a_exempt_is_urgent :
      assert property (@(posedge clk) disable iff (!rst_n) col_exempt[s][r] == urgent[s][r])
      else begin
        failures++;
        $error("subchannel %0d rank %0d: column exemption %0d while urgent is %0d", s, r,
               col_exempt[s][r], urgent[s][r]);
      end

      // A raised POSTPONE may end urgent with no payment
      a_urgent_until_paid :
      assert property (@(posedge clk) disable iff (!rst_n)
        (ran_twice && urgent_before[s][r] && !paid_before[s][r] &&
         postpone_before <= postpone_twice) |-> (urgent[s][r] && col_exempt[s][r]))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: urgent or exemption dropped with no refresh", s, r);
      end

      // RAA FLAGS
      logic [NUM_BANKS-1:0] block_rise;

      assign block_rise = act_block[s][r] & ~block_before[s][r];

      a_flags_late :
      assert property (@(posedge clk) disable iff (!rst_n)
        was_running |->
          (act_block[s][r] == at_level(count_before[s][r], raammt_before) &&
           rfm_req[s][r] == |at_level(count_before[s][r], raaimt_before) &&
           hot[s][r] == at_level(count_before[s][r], hot_level_before)))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: RAA flags not formed from the counts of the cycle before",
               s, r);
      end

      a_flags_after_reset :
      assert property (@(posedge clk) disable iff (!rst_n)
        !was_running |->
          (act_block[s][r] == {NUM_BANKS{COUNT_RESET >= CFG_RESET.raammt}} &&
           rfm_req[s][r] == (COUNT_RESET >= CFG_RESET.raaimt) &&
           hot[s][r] == {NUM_BANKS{COUNT_RESET >= CFG_RESET.rh_hot}} &&
           !mmt_reach[s][r] && mmt_bank[s][r] == '0))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: RAA flags not at their reset values", s, r);
      end

      a_reach_pulse :
      assert property (@(posedge clk) disable iff (!rst_n)
        was_running |->
          (mmt_reach[s][r] == (block_rise != '0) && mmt_bank[s][r] == lowest_bank(block_rise)))
      else begin
        failures++;
        $error("subchannel %0d rank %0d: mmt_reach %0d bank %0d for rising blocks %h", s, r,
               mmt_reach[s][r], mmt_bank[s][r], block_rise);
      end

      // Scheduler rule 6 is part of the condition, as in the proof
      for (genvar l = 0; l < NUM_PASS; l++) begin : g_lane
        logic [BANK_W-1:0] bank;

        assign bank = {lane[s][l].bg, lane[s][l].ba};

        a_block_exact :
        assert property (@(posedge clk) disable iff (!rst_n)
          (was_running && lane[s][l].valid && lane[s][l].cls == CLS_ACT &&
           lane[s][l].rank == RANK_W'(r) && !act_block[s][r][bank] &&
           !activated_before[s][r][bank]) |-> raa_count[s][r][bank] < raammt_before)
        else begin
          failures++;
          $error("subchannel %0d rank %0d lane %0d: activate to bank %0d at count %0d, RAAMMT %0d",
                 s, r, l, bank, raa_count[s][r][bank], raammt_before);
        end
      end
    end
  end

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
