// One tq_pool as the formal checks see it, with the excess its loan state stands for.
interface tq_formal_pool_view;
  import tq_pkg::*;

  localparam int unsigned SUM_W = ELIMIT_W + 2;

  // Ring input port, ahead of the input register
  logic                       ring_valid;
  logic        [  FLIT_W-1:0] ring_data;

  // Pool registers, held
  logic        [    MW_W-1:0] base;
  logic        [    MW_W-1:0] floor;
  logic        [  POOL_W-1:0] max_borrow;
  logic                       enable;
  logic                       active_master;
  logic        [ LEASE_W-1:0] lease;
  logic        [ ROUND_W-1:0] round;

  // Ports, with the flit of the input register that the unit decides on
  logic                       in_valid;
  logic        [  FLIT_W-1:0] in_data;
  logic                       out_valid;
  logic        [  FLIT_W-1:0] out_data;
  logic        [    MW_W-1:0] limit_out;
  logic                       in_use_out;
  logic                       rejoin_out;
  pool_event_t                events;
  pool_state_t                state;

  // Unit state
  logic        [  IDLE_W-1:0] idle;
  logic                       lease_seen;
  logic                       restore_seen;
  logic                       rejoin;
  logic                       first_dropped_q;
  logic                       issued;
  logic                       enable_q;
  logic                       master_q;
  logic        [  POOL_W-1:0] borrowed;
  logic        [  LENT_W-1:0] lent;
  logic        [  LENT_W-1:0] claim;
  logic signed [ELIMIT_W-1:0] limit;
  logic                       take;
  logic                       issue;
  logic                       dropped;
  logic                       stage1_valid;
  logic                       stage1_visit;
  token_t                     stage1_flit;
  logic                       stage2_valid;
  token_t                     stage2_flit;
  logic                       out_valid_q;
  logic        [  FLIT_W-1:0] out_flit;

  // Visit in its second cycle
  logic                       write;
  logic        [  POOL_W-1:0] visit_borrowed;
  logic        [  LENT_W-1:0] visit_lent;
  logic        [  LENT_W-1:0] visit_claim;
  logic        [  POOL_W-1:0] visit_free;
  logic        [  POOL_W-1:0] visit_recall;
  logic        [  POOL_W-1:0] borrowed_next;
  logic        [  LENT_W-1:0] lent_next;
  logic        [  LENT_W-1:0] claim_next;
  logic        [  POOL_W-1:0] free_next;

  // Events inside the unit
  logic                       lend;
  logic                       borrow;
  logic                       recall;
  logic                       expiry;
  logic        [ EPOCH_W-1:0] issue_epoch;

  // LIMITS
  logic signed [   SUM_W-1:0] floor_excess;  // min(G, PWR_LIMIT) - PWR_LIMIT
  logic signed [   SUM_W-1:0] excess;  // E - PWR_LIMIT
  logic signed [   SUM_W-1:0] excess_next;
  logic                       holder;
  logic        [        31:0] lease_end;
  logic        [        31:0] restore_end;
  logic        [        31:0] regen_end;

  always_comb begin
    floor_excess = $signed(SUM_W'((floor < base) ? floor : base)) - $signed(SUM_W'(base));
    if (rejoin) excess = floor_excess;
    else excess = $signed(SUM_W'(borrowed)) - $signed(SUM_W'(lent));
    excess_next = $signed(SUM_W'(borrowed_next)) - $signed(SUM_W'(lent_next));
    holder      = borrowed != '0 || lent != '0;
    lease_end   = 32'(lease);
    restore_end = 32'(lease) + 32'(round);
    regen_end   = 32'(lease) + 2 * 32'(round);
  end

endinterface
