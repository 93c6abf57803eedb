// Reference of the gate's decisions for its property sets: holds, offer order and expected ports.
module tq_gate_model
  import tq_pkg::*;
#(
    parameter int unsigned HOLD_OFFERS      = 3,
    parameter int unsigned LAST_RESET_CYCLE = 4,  // offer 3 is decided 4 cycles after reset
    parameter int unsigned COUNT_W          = 3,
    localparam int unsigned PASS_COUNT_W = $clog2(NUM_CAND + 1)
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input cand_t    [NUM_SUBCH-1:0][NUM_CAND-1:0]                cand,
    input outcome_e [NUM_SUBCH-1:0][NUM_CAND-1:0]                outcome,

    output logic                                                 reset_offer,  // offers 1 to 3, reset
    output logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   passed,
    output logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   refresh_class,
    output logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   scope_held,
    output logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   earlier_left_out,  // same scope
    output logic [NUM_SUBCH-1:0][NUM_CAND-1:0][PASS_COUNT_W-1:0] earlier_passes,
    output logic [NUM_SUBCH-1:0][NUM_CAND-1:0][PASS_COUNT_W-1:0] tenant_rank,  // m of an activate
    output logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                   accept_q,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0]                   valid_q,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][        CA_W-1:0] ca0_q,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][        CA_W-1:0] ca1_q,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][      RANK_W-1:0] cs_q,
    output logic [NUM_SUBCH-1:0][NUM_PASS-1:0][      SLOT_W-1:0] slot_q
);

  // CYCLES SINCE RESET
  logic [COUNT_W-1:0] high_count;  // saturates

  always_ff @(posedge clk) begin
    if (!rst_n) high_count <= '0;
    else if (high_count != '1) high_count <= high_count + 1'b1;
  end

  assign reset_offer = !rst_n || high_count <= COUNT_W'(LAST_RESET_CYCLE);

  // PASSES
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        passed[s][c] = outcome[s][c] == OUT_PASS || outcome[s][c] == OUT_PASS_FORCED;
        refresh_class[s][c] = cand[s][c].cls inside {CLS_REF_AB, CLS_REF_SB, CLS_RFM_AB,
                                                     CLS_RFM_SB, CLS_PRE_PB, CLS_PRE_SB,
                                                     CLS_PRE_AB};
      end
    end
  end

  // LEAVE-OUTS OF THE LAST THREE OFFERS
  logic [NUM_SUBCH-1:0][HOLD_OFFERS-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] left_out;
  logic [NUM_SUBCH-1:0][  NUM_RANKS-1:0][NUM_BANKS-1:0]                held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_out <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        logic [NUM_RANKS-1:0][NUM_BANKS-1:0] offer_left_out;
        offer_left_out = '0;
        for (int c = 0; c < NUM_CAND; c++) begin
          if (cand[s][c].valid && !passed[s][c]) offer_left_out[cand[s][c].rank] |= cand[s][c].scope;
        end
        for (int k = HOLD_OFFERS - 1; k > 0; k--) left_out[s][k] <= left_out[s][k-1];
        left_out[s][0] <= offer_left_out;
      end
    end
  end

  always_comb begin
    held = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int k = 0; k < HOLD_OFFERS; k++) held[s] |= left_out[s][k];
    end
  end

  // EARLIER CANDIDATES OF THE OFFER
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        earlier_left_out[s][c] = 1'b0;
        earlier_passes[s][c]   = '0;
        tenant_rank[s][c]      = PASS_COUNT_W'(1);
        scope_held[s][c]       = |(held[s][cand[s][c].rank] & cand[s][c].scope);
        for (int e = 0; e < c; e++) begin
          if (cand[s][e].valid && !passed[s][e] && cand[s][e].rank == cand[s][c].rank &&
              |(cand[s][e].scope & cand[s][c].scope))
            earlier_left_out[s][c] = 1'b1;
          if (passed[s][e]) earlier_passes[s][c]++;
          if (passed[s][e] && cand[s][e].cls == CLS_ACT && cand[s][e].tenant == cand[s][c].tenant)
            tenant_rank[s][c]++;
        end
      end
    end
  end

  // EXPECTED PORTS
  // The passes of each decision in offer order, registered like the PHY lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q <= '0;
      valid_q  <= '0;
      ca0_q    <= '0;
      ca1_q    <= '0;
      cs_q     <= '0;
      slot_q   <= '0;
    end else begin
      accept_q <= passed;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        valid_q[s] <= '0;
        for (int c = 0; c < NUM_CAND; c++) begin
          for (int l = 0; l < NUM_PASS; l++) begin
            if (passed[s][c] && earlier_passes[s][c] == PASS_COUNT_W'(l)) begin
              valid_q[s][l] <= 1'b1;
              ca0_q[s][l]   <= cand[s][c].ca0;
              ca1_q[s][l]   <= cand[s][c].ca1;
              cs_q[s][l]    <= cand[s][c].rank;
              slot_q[s][l]  <= cand[s][c].slot;
            end
          end
        end
      end
    end
  end

endmodule
