// Refresh state from tq_ref_guard: column exemption, RAAMMT blocks and scheduler hints.
interface tq_ref_if;
  import tq_pkg::*;

  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] col_exempt;  // urgent, so reads and writes pass unthrottled
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] act_block;  // bank at RAAMMT
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] pullin;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] urgent;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] rfm_req;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] hot;  // count at or above RH_HOT in force
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] mmt_reach;  // one-cycle pulse, a bank's block flag rose
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][BANK_W-1:0] mmt_bank;  // lowest such bank

  modport ref_guard(
      output col_exempt,
      output act_block,
      output pullin,
      output urgent,
      output rfm_req,
      output hot,
      output mmt_reach,
      output mmt_bank
  );
  modport gate(input col_exempt, input act_block, input hot);
  modport unit(
      input col_exempt,
      input act_block,
      input pullin,
      input urgent,
      input rfm_req,
      input hot,
      input mmt_reach,
      input mmt_bank
  );
endinterface
