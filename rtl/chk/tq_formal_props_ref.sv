// Urgent refresh, the column exemption that follows it, and both lasting until a refresh is paid.
module tq_formal_props_ref
  import tq_pkg::*;
#(
    parameter int unsigned DEBT_W = 5
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic   [REF_LIMIT_W-1:0]                            postpone_limit,
    input issue_t [  NUM_SUBCH-1:0][ NUM_PASS-1:0]             lane,
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0][DEBT_W-1:0] debt,            // signed
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0]             urgent,
    input logic   [  NUM_SUBCH-1:0][NUM_RANKS-1:0]             col_exempt
);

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
    end
  end

endmodule
