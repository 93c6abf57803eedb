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

  localparam logic [RAA_W-1:0] COUNT_MAX = '1;
  localparam logic [RAA_W-1:0] COUNT_RESET = CFG_RESET.raammt;
  localparam logic BLOCK_RESET = COUNT_RESET >= CFG_RESET.raammt;
  localparam logic REQUEST_RESET = COUNT_RESET >= CFG_RESET.raaimt;

  // SCOPE OF EACH LANE
  logic [NUM_BANKS-1:0] act_hit;
  logic [NUM_BANKS-1:0] rfm_hit;
  logic [NUM_BANKS-1:0] ref_hit;

  always_comb begin
    act_hit = '0;
    rfm_hit = '0;
    ref_hit = '0;
    for (int l = 0; l < NUM_PASS; l++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (act[l] && bank[l] == BANK_W'(b)) act_hit[b] = 1'b1;
        if (rfm_ab[l] || (rfm_sb[l] && bank[l][BA_W-1:0] == BA_W'(b))) rfm_hit[b] = 1'b1;
        if (ref_ab[l] || (ref_sb[l] && bank[l][BA_W-1:0] == BA_W'(b))) ref_hit[b] = 1'b1;
      end
    end
  end

  // NEXT COUNTS AND FLAGS PER OUTCOME
  // Each outcome has its own threshold on the present count, so the lanes only select results.
  logic [NUM_BANKS-1:0][RAA_W-1:0] count_next;
  logic [NUM_BANKS-1:0]            block_next;
  logic [NUM_BANKS-1:0]            request_next;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (act_hit[b]) begin
        count_next[b]   = (count[b] == COUNT_MAX) ? COUNT_MAX : count[b] + 1'b1;
        block_next[b]   = {1'b0, count[b]} >= block_act;
        request_next[b] = {1'b0, count[b]} >= request_act;
      end else if (rfm_hit[b]) begin
        count_next[b]   = (count[b] > raaimt) ? count[b] - raaimt : '0;
        block_next[b]   = {1'b0, count[b]} >= block_rfm;
        request_next[b] = {1'b0, count[b]} >= request_rfm;
      end else if (ref_hit[b]) begin
        count_next[b]   = (count[b] > ref_dec) ? count[b] - ref_dec : '0;
        block_next[b]   = {1'b0, count[b]} >= block_ref;
        request_next[b] = {1'b0, count[b]} >= request_ref;
      end else begin
        count_next[b]   = count[b];
        block_next[b]   = {1'b0, count[b]} >= block_keep;
        request_next[b] = {1'b0, count[b]} >= request_keep;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count     <= {NUM_BANKS{COUNT_RESET}};
      act_block <= {NUM_BANKS{BLOCK_RESET}};
      rfm_req   <= REQUEST_RESET;
    end else begin
      count     <= count_next;
      act_block <= block_next;
      rfm_req   <= |request_next;
    end
  end

endmodule
