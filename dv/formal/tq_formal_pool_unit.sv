// Checks of one tq_pool that the proof of the ring takes as given.
module tq_formal_pool_unit
  import tq_pkg::*;
#(
    parameter int unsigned SUM_W = ELIMIT_W + 2
) (
    input logic clk,
    input logic started,
    input logic rst_n,

    // Pool registers, held
    input logic [   MW_W-1:0] base,
    input logic [   MW_W-1:0] floor,
    input logic [ POOL_W-1:0] max_borrow,
    input logic               enable,
    input logic               active_master,
    input logic [LEASE_W-1:0] lease,
    input logic [ROUND_W-1:0] round,

    // Ports, with the flit of the input register that the unit decides on
    input logic                     in_valid,
    input logic        [FLIT_W-1:0] in_data,
    input logic                     out_valid,
    input logic        [FLIT_W-1:0] out_data,
    input logic        [  MW_W-1:0] limit_out,
    input logic                     in_use_out,
    input logic                     rejoin_out,
    input pool_event_t              events,
    input pool_state_t              state,

    // Unit state
    input logic        [  IDLE_W-1:0] idle,
    input logic                       lease_seen,
    input logic                       restore_seen,
    input logic                       rejoin,
    input logic                       first_dropped_q,
    input logic                       issued,
    input logic                       enable_q,
    input logic                       master_q,
    input logic        [  POOL_W-1:0] borrowed,
    input logic        [  LENT_W-1:0] lent,
    input logic        [  LENT_W-1:0] claim,
    input logic signed [ELIMIT_W-1:0] limit,
    input logic                       take,
    input logic                       issue,
    input logic                       dropped,
    input logic                       stage1_valid,
    input logic                       stage1_visit,
    input token_t                     stage1_flit,
    input logic                       stage2_valid,
    input token_t                     stage2_flit,
    input logic                       out_valid_q,
    input logic        [  FLIT_W-1:0] out_flit,

    // Visit in its second cycle
    input logic              write,
    input logic [POOL_W-1:0] visit_borrowed,
    input logic [LENT_W-1:0] visit_lent,
    input logic [LENT_W-1:0] visit_claim,
    input logic [POOL_W-1:0] visit_free,
    input logic [POOL_W-1:0] visit_recall,
    input logic [POOL_W-1:0] borrowed_next,
    input logic [LENT_W-1:0] lent_next,
    input logic [LENT_W-1:0] claim_next,
    input logic [POOL_W-1:0] free_next,

    output logic signed [SUM_W-1:0] excess,  // E - PWR_LIMIT
    output logic signed [SUM_W-1:0] excess_next  // as the visit writes it
);

  localparam int unsigned HIST = 3;

  function automatic logic is_token(input logic valid, input token_t data);
    return valid && data.kind == FLIT_TOKEN;
  endfunction

  // LIMITS
  logic signed [SUM_W-1:0] floor_excess;  // min(G, PWR_LIMIT) - PWR_LIMIT
  logic                    holder;
  logic        [     31:0] lease_end;
  logic        [     31:0] restore_end;
  logic        [     31:0] regen_end;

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

  // LOAN STATE
  always_comb begin
    if (started) begin
      assert (limit == $signed(ELIMIT_W'(base)) + ELIMIT_W'(excess));
      assert (!(borrowed != '0 && lent != '0));
      assert (claim <= lent);
      assert (borrowed <= max_borrow);
      if (rejoin)
        assert (!holder && claim == '0);
        else assert (excess >= floor_excess);
      assert (floor_excess <= 0 && floor_excess >= -$signed(SUM_W'(2 ** MW_W - 1)));
      assert (excess <= $signed(SUM_W'(POOL_MAX)));
      if (!enable) assert (!holder);

      // idle counter and the lease flags
      assert (lease_seen == (32'(idle) > lease_end));
      assert (restore_seen == (32'(idle) > restore_end));
      if (borrowed != '0) assert (32'(idle) <= lease_end);
      if (lent != '0) assert (32'(idle) <= restore_end);
      if (rejoin) assert (32'(idle) <= regen_end);
      if (issued) assert (active_master && !rejoin);

      // with the registers held, enabling and becoming the active master never happen
      assert ((enable_q || !enable) && (master_q || !active_master));
    end
  end

  // VISIT PIPELINE
  // The token stays in the pipeline and the state holds from the take to the write.
  always_comb begin
    if (started) begin
      if (stage1_visit)
        assert (is_token(stage1_valid, stage1_flit) && idle == '0 && !rejoin && !write);
      if (write) begin
        assert (is_token(stage2_valid, stage2_flit) && idle == IDLE_W'(1) && !rejoin);
        assert (visit_borrowed == borrowed && visit_lent == lent && visit_claim == claim);
        assert (visit_free == stage2_flit.free && visit_recall == stage2_flit.recall);

        // A visit moves budget between the state and the token, never creates it
        assert (excess_next + $signed(
            SUM_W'(free_next)
        ) <= excess + $signed(
            SUM_W'(stage2_flit.free)
        ));
        assert (excess_next >= floor_excess);
        assert (!(borrowed_next != '0 && lent_next != '0));
        assert (claim_next <= lent_next);
      end
    end
  end

  // ARRIVALS AND ISSUE
  always_comb begin
    if (!rst_n) assert (!out_valid);
    if (rst_n) begin
      if (dropped) assert (is_token(in_valid, in_data));
      assert (take == (is_token(in_valid, in_data) && !dropped && enable));
      if (issue) assert (active_master && !in_valid && 32'(idle) >= regen_end);
    end
  end

endmodule
