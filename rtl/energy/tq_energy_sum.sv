// Energy of every cycle from the issue bus and the power state of each rank, in pipeline stages.
module tq_energy_sum
  import tq_pkg::*;
#(
    parameter int unsigned CYCLE_W = 20
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic   [ WEIGHT_W-1:0]               ew_act,
    input  logic   [ WEIGHT_W-1:0]               ew_rd,
    input  logic   [ WEIGHT_W-1:0]               ew_wr,
    input  logic   [ WEIGHT_W-1:0]               ew_ref_ab,
    input  logic   [ WEIGHT_W-1:0]               ew_ref_sb,
    input  logic   [ WEIGHT_W-1:0]               bg_active,
    input  logic   [ WEIGHT_W-1:0]               bg_pd,
    input  logic   [ WEIGHT_W-1:0]               bg_sr,
    input  logic                                 period_end,
    input  issue_t [NUM_SUBCH-1:0][NUM_PASS-1:0] lane,
    output logic   [  CYCLE_W-1:0]               cycle_energy,
    output logic   [  CYCLE_W-1:0]               cycle_cmd_energy,  // command part of cycle_energy
    output logic                                 cycle_last         // energy closes a period
);

  localparam int unsigned NUM_LANES = NUM_SUBCH * NUM_PASS;
  localparam int unsigned NUM_PAIRS = NUM_RANKS_TOTAL / 2;
  localparam int unsigned PAIR_W = WEIGHT_W + 1;
  localparam int unsigned CMD_SUM_W = WEIGHT_W + $clog2(NUM_LANES);
  localparam int unsigned BG_SUM_W = PAIR_W + $clog2(NUM_PAIRS);

  typedef enum logic [1:0] {
    RANK_ACTIVE = 2'd0,
    RANK_PD     = 2'd1,
    RANK_SR     = 2'd2
  } rank_state_e;

  // RANK STATE
  // Later lanes win, as they follow in offer order.
  rank_state_e [NUM_SUBCH-1:0][NUM_RANKS-1:0] state_q;
  rank_state_e [NUM_SUBCH-1:0][NUM_RANKS-1:0] state_next;

  always_comb begin
    state_next = state_q;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned l = 0; l < NUM_PASS; l++) begin
        if (lane[s][l].valid) begin
          case (lane[s][l].cls)
            CLS_PDE:  state_next[s][lane[s][l].rank] = RANK_PD;
            CLS_SRE:  state_next[s][lane[s][l].rank] = RANK_SR;
            CLS_EXIT: state_next[s][lane[s][l].rank] = RANK_ACTIVE;
            default:  ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        for (int unsigned r = 0; r < NUM_RANKS; r++) state_q[s][r] <= RANK_ACTIVE;
      end
    end else begin
      state_q <= state_next;
    end
  end

  // WEIGHTS
  rank_state_e [NUM_RANKS_TOTAL-1:0]               flat_state;
  logic        [      NUM_LANES-1:0][WEIGHT_W-1:0] lane_weight;
  logic        [NUM_RANKS_TOTAL-1:0][WEIGHT_W-1:0] rank_weight;

  assign flat_state = state_q;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned l = 0; l < NUM_PASS; l++) begin
        lane_weight[s*NUM_PASS+l] = '0;
        if (lane[s][l].valid) begin
          lane_weight[s*NUM_PASS+l] =
              command_weight(lane[s][l].cls, ew_act, ew_rd, ew_wr, ew_ref_ab, ew_ref_sb);
        end
      end
    end

    for (int unsigned k = 0; k < NUM_RANKS_TOTAL; k++) begin
      case (flat_state[k])
        RANK_PD: rank_weight[k] = bg_pd;
        RANK_SR: rank_weight[k] = bg_sr;
        default: rank_weight[k] = bg_active;
      endcase
    end
  end

  // STAGE 1: LANE WEIGHTS AND RANK PAIRS
  logic [NUM_LANES-1:0][WEIGHT_W-1:0] lane_weight_q;
  logic [NUM_PAIRS-1:0][  PAIR_W-1:0] pair_weight_q;
  logic                               last1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_weight_q <= '0;
      pair_weight_q <= '0;
      last1_q       <= 1'b0;
    end else begin
      lane_weight_q <= lane_weight;
      for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
        pair_weight_q[p] <= PAIR_W'(rank_weight[2*p]) + PAIR_W'(rank_weight[2*p+1]);
      end
      last1_q <= period_end;
    end
  end

  // STAGE 2: COMMAND AND BACKGROUND SUMS
  logic [CMD_SUM_W-1:0] cmd_sum_q;
  logic [ BG_SUM_W-1:0] bg_sum_q;
  logic                 last2_q;

  logic [ BG_SUM_W-1:0] bg_sum;

  always_comb begin
    bg_sum = '0;
    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      bg_sum += BG_SUM_W'(pair_weight_q[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_sum_q <= '0;
      bg_sum_q  <= '0;
      last2_q   <= 1'b0;
    end else begin
      cmd_sum_q <= (CMD_SUM_W'(lane_weight_q[0]) + CMD_SUM_W'(lane_weight_q[1])) +
          (CMD_SUM_W'(lane_weight_q[2]) + CMD_SUM_W'(lane_weight_q[3]));
      bg_sum_q <= bg_sum;
      last2_q <= last1_q;
    end
  end

  // STAGE 3: ENERGY OF THE CYCLE
  logic [CYCLE_W-1:0] cycle_q;
  logic [CYCLE_W-1:0] cycle_cmd_q;
  logic               last3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q     <= '0;
      cycle_cmd_q <= '0;
      last3_q     <= 1'b0;
    end else begin
      cycle_q     <= CYCLE_W'(cmd_sum_q) + CYCLE_W'(bg_sum_q);
      cycle_cmd_q <= CYCLE_W'(cmd_sum_q);
      last3_q     <= last2_q;
    end
  end

  assign cycle_energy     = cycle_q;
  assign cycle_cmd_energy = cycle_cmd_q;
  assign cycle_last       = last3_q;

endmodule
