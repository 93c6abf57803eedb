// Rolling activate counts of the 32 banks of one rank, with the RAAMMT block and RAAIMT request.
module tq_ref_raa
  import tq_pkg::*;
  import tq_csr_pkg::CFG_RESET;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [    RAA_W-1:0]             raaimt,
    input  logic [    RAA_W-1:0]             ref_dec,
    input  logic [      RAA_W:0]             block_keep,    // least count blocked after no update
    input  logic [      RAA_W:0]             block_act,     // after an activate
    input  logic [      RAA_W:0]             block_rfm,     // after refresh management
    input  logic [      RAA_W:0]             block_ref,     // after a refresh
    input  logic [      RAA_W:0]             request_keep,  // same, for RAAIMT
    input  logic [      RAA_W:0]             request_act,
    input  logic [      RAA_W:0]             request_rfm,
    input  logic [      RAA_W:0]             request_ref,
    input  logic [ NUM_PASS-1:0]             act,           // per lane, to this rank
    input  logic [ NUM_PASS-1:0]             ref_ab,
    input  logic [ NUM_PASS-1:0]             ref_sb,
    input  logic [ NUM_PASS-1:0]             rfm_ab,
    input  logic [ NUM_PASS-1:0]             rfm_sb,
    input  logic [ NUM_PASS-1:0][BANK_W-1:0] bank,
    output logic [NUM_BANKS-1:0][ RAA_W-1:0] count,
    output logic [NUM_BANKS-1:0]             act_block,
    output logic                             rfm_req
);

  localparam int unsigned SUM_W = RAA_W + 1;
  localparam logic [RAA_W-1:0] COUNT_RESET = CFG_RESET.raammt;
  localparam logic BLOCK_RESET = COUNT_RESET >= CFG_RESET.raammt;
  localparam logic REQUEST_RESET = COUNT_RESET >= CFG_RESET.raaimt;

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

  // FLAGS PER OUTCOME
  // Each outcome has its own threshold on the present count, so the lanes only select results.
  logic [NUM_BANKS-1:0] block_next;
  logic [NUM_BANKS-1:0] request_next;
  logic [NUM_BANKS-1:0] take_off_next;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      take_off_next[b] = 1'b0;
      if (act_hit[b]) begin
        block_next[b]   = {1'b0, count[b]} >= block_act;
        request_next[b] = {1'b0, count[b]} >= request_act;
      end else if (rfm_hit[b%BANKS_PER_BG]) begin
        block_next[b]    = {1'b0, count[b]} >= block_rfm;
        request_next[b]  = {1'b0, count[b]} >= request_rfm;
        take_off_next[b] = 1'b1;
      end else if (ref_hit[b%BANKS_PER_BG]) begin
        block_next[b]    = {1'b0, count[b]} >= block_ref;
        request_next[b]  = {1'b0, count[b]} >= request_ref;
        take_off_next[b] = 1'b1;
      end else begin
        block_next[b]   = {1'b0, count[b]} >= block_keep;
        request_next[b] = {1'b0, count[b]} >= request_keep;
      end
    end
  end

  // DECREMENT PER BA
  // Refresh management wins over a refresh, as it does for a bank.
  logic [BANKS_PER_BG-1:0][SUM_W-1:0] minus_next;

  always_comb begin
    for (int a = 0; a < BANKS_PER_BG; a++) begin
      if (rfm_hit[a]) minus_next[a] = -{1'b0, raaimt};
      else minus_next[a] = -{1'b0, ref_dec};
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
    end else begin
      base      <= count;
      add_one   <= act_hit;
      take_off  <= take_off_next;
      minus     <= minus_next;
      act_block <= block_next;
      rfm_req   <= |request_next;
    end
  end

endmodule
