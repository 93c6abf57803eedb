// Split of the channel activate headroom between the two subchannels, and the shared priority.
module tq_act_split
  import tq_pkg::*;
#(
    parameter int unsigned MAX_ADD = 4,
    parameter int unsigned ADD_W   = 3,
    parameter int unsigned SUM_W   = 15
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [ACT_LIMIT_W-1:0]               chan_limit,
    input logic [      MAX_ADD:0][   SUM_W-1:0] sum_next,
    input logic [      ADD_W-1:0]               add,
    input logic [  NUM_SUBCH-1:0][ ALLOW_W-1:0] demand,          // activates of the next offer
    input logic [  NUM_SUBCH-1:0]               split_withheld,  // on a channel-wide headroom
    input logic [  NUM_SUBCH-1:0][TENANT_W-1:0] split_tenant,    // of the first such withhold
    input logic [  NUM_SUBCH-1:0][  RANK_W-1:0] split_rank,
    input logic [  NUM_SUBCH-1:0][  BANK_W-1:0] split_bank,
    input logic [  NUM_SUBCH-1:0]               act_passed,

    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             split_clear,  // no headroom frees it
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][RANK_W-1:0] cand_rank,
    input logic [NUM_SUBCH-1:0][NUM_CAND-1:0][BANK_W-1:0] cand_bank,

    output logic [NUM_SUBCH-1:0][ ALLOW_W-1:0] chan_allow,
    output logic                               priority_subch,  // for the permits registered now
    output logic [NUM_SUBCH-1:0]               flag,
    output logic [NUM_SUBCH-1:0][TENANT_W-1:0] flag_tenant
);

  localparam logic [ACT_LIMIT_W-1:0] HEAD_MAX = ACT_LIMIT_W'(NUM_SUBCH * NUM_PASS);

  // RESERVED DEMAND
  // A flag registered in the last cycle stands for a replay that C1 may not show yet, so it
  // counts as one activate of demand.
  logic [NUM_SUBCH-1:0]              flag_q;
  logic [NUM_SUBCH-1:0][ALLOW_W-1:0] demand_held;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      demand_held[s] = (flag_q[s] && demand[s] == '0) ? ALLOW_W'(1) : demand[s];
    end
  end

  // SHARES PER OUTCOME
  // Index [add][priority subchannel]
  logic [MAX_ADD:0][NUM_SUBCH-1:0][NUM_SUBCH-1:0][ALLOW_W-1:0] share;

  always_comb begin
    for (int unsigned k = 0; k <= MAX_ADD; k++) begin
      logic [HEAD_W-1:0] head;
      head = HEAD_W'(limit_room(chan_limit, ACT_LIMIT_W'(sum_next[k]), HEAD_MAX));
      for (int unsigned p = 0; p < NUM_SUBCH; p++) begin
        share[k][p] = split_allow(head, demand_held, p[0]);
      end
    end
  end

  // WITHHELD FLAGS
  // A pass clears the flag even when another activate of the subchannel is withheld in the same
  // cycle, to avoid one subchannel keeping the last unit while it has two activates queued.
  // A leave-out of the remembered activate that no headroom frees clears it too, unless another
  // channel-wide withhold in the same cycle takes the flag over.
  logic [NUM_SUBCH-1:0]               older_q;
  logic [NUM_SUBCH-1:0]               flag_next;
  logic [NUM_SUBCH-1:0]               older_next;
  logic [NUM_SUBCH-1:0]               arm;  // remember the first withhold of this cycle
  logic                               turn_q;  // tie priority, toggles every cycle
  logic [NUM_SUBCH-1:0][TENANT_W-1:0] flag_tenant_q;
  logic [NUM_SUBCH-1:0][  RANK_W-1:0] flag_rank_q;
  logic [NUM_SUBCH-1:0][  BANK_W-1:0] flag_bank_q;
  logic [NUM_SUBCH-1:0][ ALLOW_W-1:0] chan_allow_q;
  logic [NUM_SUBCH-1:0]               split_release;

  // A leave-out that no headroom frees, of the activate the flag remembers. Both sides of the
  // compare are registered, so only the AND with split_clear joins the flag update.
  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      split_release[s] = 1'b0;
      for (int unsigned c = 0; c < NUM_CAND; c++) begin
        if (split_clear[s][c] && cand_rank[s][c] == flag_rank_q[s] &&
            cand_bank[s][c] == flag_bank_q[s])
          split_release[s] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      if (act_passed[s]) flag_next[s] = 1'b0;
      else if (split_withheld[s]) flag_next[s] = 1'b1;
      else if (split_release[s]) flag_next[s] = 1'b0;
      else flag_next[s] = flag_q[s];
      arm[s] = !act_passed[s] && split_withheld[s] && (!flag_q[s] || split_release[s]);
    end
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      older_next[s] = flag_next[s] && (!flag_next[NUM_SUBCH-1-s] || older_q[s]);
    end
  end

  // PRIORITY
  always_comb begin
    if (flag_next[0] != flag_next[1]) priority_subch = flag_next[1];
    else if (older_next[0]) priority_subch = 1'b0;
    else if (older_next[1]) priority_subch = 1'b1;
    else priority_subch = turn_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_q        <= '0;
      older_q       <= '0;
      turn_q        <= 1'b0;
      flag_tenant_q <= '0;
      flag_rank_q   <= '0;
      flag_bank_q   <= '0;
      chan_allow_q  <= '0;
    end else begin
      flag_q       <= flag_next;
      older_q      <= older_next;
      turn_q       <= !turn_q;
      chan_allow_q <= share[add][priority_subch];
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        if (arm[s]) begin
          flag_tenant_q[s] <= split_tenant[s];
          flag_rank_q[s]   <= split_rank[s];
          flag_bank_q[s]   <= split_bank[s];
        end
      end
    end
  end

  assign chan_allow  = chan_allow_q;
  assign flag        = flag_q;
  assign flag_tenant = flag_tenant_q;

endmodule
