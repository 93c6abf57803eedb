// Idle-rank power-down requests under a power or thermal cap.
module tq_therm_pd
  import tq_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  capped,
    input  logic   [TIMEOUT_W-1:0]                pd_idle,
    input  logic   [NUM_SUBCH-1:0][NUM_RANKS-1:0] offered,
    input  issue_t [NUM_SUBCH-1:0][ NUM_PASS-1:0] lane,
    output logic   [NUM_SUBCH-1:0][NUM_RANKS-1:0] pd_req
);

  localparam logic [TIMEOUT_W-1:0] COUNT_MAX = '1;

  // SLEEP STATE
  // Later lanes win, as they follow in offer order.
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] asleep_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] asleep_next;

  always_comb begin
    asleep_next = asleep_q;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned l = 0; l < NUM_PASS; l++) begin
        if (lane[s][l].valid) begin
          case (lane[s][l].cls)
            CLS_PDE, CLS_SRE: asleep_next[s][lane[s][l].rank] = 1'b1;
            CLS_EXIT:         asleep_next[s][lane[s][l].rank] = 1'b0;
            default:          ;
          endcase
        end
      end
    end
  end

  // IDLE COUNTS
  // The count and its compare are formed from flops, so the issue bus only selects the result.
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][TIMEOUT_W-1:0] idle_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][TIMEOUT_W-1:0] idle_inc;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                idle_reached;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                quiet;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][TIMEOUT_W-1:0] idle_next;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                req_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                req_next;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        idle_inc[s][r]     = (idle_q[s][r] == COUNT_MAX) ? COUNT_MAX : idle_q[s][r] + 1'b1;
        idle_reached[s][r] = idle_inc[s][r] >= pd_idle;

        quiet[s][r]        = capped && !offered[s][r] && !asleep_next[s][r];
        idle_next[s][r]    = quiet[s][r] ? idle_inc[s][r] : '0;
        req_next[s][r]     = quiet[s][r] && idle_reached[s][r];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asleep_q <= '0;
      idle_q   <= '0;
      req_q    <= '0;
    end else begin
      asleep_q <= asleep_next;
      idle_q   <= idle_next;
      req_q    <= req_next;
    end
  end

  assign pd_req = req_q;

endmodule
