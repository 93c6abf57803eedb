// Rolling activate counts of the 32 banks of one rank and the flags formed from them.
module tq_ref_raa
  import tq_pkg::*;
  import tq_csr_pkg::CFG_RESET;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [    RAA_W-1:0]             raaimt,
    input  logic [    RAA_W-1:0]             raammt,
    input  logic [    RAA_W-1:0]             ref_dec,
    input  logic [    RAA_W-1:0]             hot_level,  // RH_HOT in force
    input  logic [ NUM_PASS-1:0]             act,        // per lane, to this rank
    input  logic [ NUM_PASS-1:0]             ref_ab,
    input  logic [ NUM_PASS-1:0]             ref_sb,
    input  logic [ NUM_PASS-1:0]             rfm_ab,
    input  logic [ NUM_PASS-1:0]             rfm_sb,
    input  logic [ NUM_PASS-1:0][BANK_W-1:0] bank,
    output logic [NUM_BANKS-1:0][ RAA_W-1:0] count,
    output logic [NUM_BANKS-1:0]             act_block,
    output logic                             rfm_req,
    output logic [NUM_BANKS-1:0]             hot,
    output logic                             mmt_reach,
    output logic [   BANK_W-1:0]             mmt_bank
);

  localparam int unsigned SUM_W = RAA_W + 1;
  localparam logic [RAA_W-1:0] COUNT_RESET = CFG_RESET.raammt;
  localparam logic BLOCK_RESET = COUNT_RESET >= CFG_RESET.raammt;
  localparam logic REQUEST_RESET = COUNT_RESET >= CFG_RESET.raaimt;
  localparam logic HOT_RESET = COUNT_RESET >= CFG_RESET.rh_hot;

  // STATE
  // A pass only marks the banks it touches, and its step is added to the count in the next
  // cycle. The one adder of a bank then works from registers, off the path from the lanes.
  logic [   NUM_BANKS-1:0][RAA_W-1:0] base;
  logic [   NUM_BANKS-1:0]            add_one;  // activated in the last cycle
  logic [   NUM_BANKS-1:0]            take_off;  // refreshed in the last cycle
  logic [BANKS_PER_BG-1:0][SUM_W-1:0] minus;  // negated decrement, per BA

  // COUNTS
  logic [   NUM_BANKS-1:0][SUM_W-1:0] step;
  logic [   NUM_BANKS-1:0][SUM_W-1:0] sum;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (take_off[b]) step[b] = minus[b%BANKS_PER_BG];
      else step[b] = SUM_W'(add_one[b]);
      sum[b] = {1'b0, base[b]} + step[b];

      // Above 511 after an activate, below 0 after a decrement
      if (sum[b][RAA_W]) count[b] = {RAA_W{add_one[b]}};
      else count[b] = sum[b][RAA_W-1:0];
    end
  end

  // SCOPE OF EACH LANE
  logic [   NUM_BANKS-1:0] act_hit;
  logic [BANKS_PER_BG-1:0] rfm_hit;  // per BA
  logic [BANKS_PER_BG-1:0] ref_hit;

  always_comb begin
    act_hit = '0;
    rfm_hit = '0;
    ref_hit = '0;
    for (int l = 0; l < NUM_PASS; l++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (act[l] && bank[l] == BANK_W'(b)) act_hit[b] = 1'b1;
      end
      for (int a = 0; a < BANKS_PER_BG; a++) begin
        if (rfm_ab[l] || (rfm_sb[l] && bank[l][BA_W-1:0] == BA_W'(a))) rfm_hit[a] = 1'b1;
        if (ref_ab[l] || (ref_sb[l] && bank[l][BA_W-1:0] == BA_W'(a))) ref_hit[a] = 1'b1;
      end
    end
  end

  // STEP OF THE NEXT CYCLE
  // An activate wins over a decrement, and refresh management over a refresh.
  logic [   NUM_BANKS-1:0]            take_off_next;
  logic [BANKS_PER_BG-1:0][SUM_W-1:0] minus_next;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      take_off_next[b] = !act_hit[b] && (rfm_hit[b%BANKS_PER_BG] || ref_hit[b%BANKS_PER_BG]);
    end
    for (int a = 0; a < BANKS_PER_BG; a++) begin
      if (rfm_hit[a]) minus_next[a] = -{1'b0, raaimt};
      else minus_next[a] = -{1'b0, ref_dec};
    end
  end

  // FLAGS
  // Every flag is compared on the count of this cycle, before this cycle's passes, so the flags
  // trail the passes by one cycle and stay off the path from the lanes.
  logic [NUM_BANKS-1:0] block_next;
  logic [NUM_BANKS-1:0] request_next;
  logic [NUM_BANKS-1:0] hot_next;
  logic [NUM_BANKS-1:0] block_rise;
  logic [   BANK_W-1:0] rise_bank;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      block_next[b]   = count[b] >= raammt;
      request_next[b] = count[b] >= raaimt;
      hot_next[b]     = count[b] >= hot_level;
    end
    block_rise = block_next & ~act_block;

    rise_bank  = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (block_rise[b]) rise_bank = BANK_W'(b);
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base      <= {NUM_BANKS{COUNT_RESET}};
      add_one   <= '0;
      take_off  <= '0;
      minus     <= '0;
      act_block <= {NUM_BANKS{BLOCK_RESET}};
      rfm_req   <= REQUEST_RESET;
      hot       <= {NUM_BANKS{HOT_RESET}};
      mmt_reach <= 1'b0;
      mmt_bank  <= '0;
    end else begin
      base      <= count;
      add_one   <= act_hit;
      take_off  <= take_off_next;
      minus     <= minus_next;
      act_block <= block_next;
      rfm_req   <= |request_next;
      hot       <= hot_next;
      mmt_reach <= |block_rise;
      mmt_bank  <= rise_bank;
    end
  end

endmodule
