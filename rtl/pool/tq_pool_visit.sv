// Two-cycle visit of a budget token: the move of the case table and the token's new amounts.
module tq_pool_visit
  import tq_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    // First visit cycle
    input  logic              start,
    input  logic              enable,
    input  logic [  MW_W-1:0] pwr_limit,
    input  logic [  MW_W-1:0] floor,
    input  logic [  MW_W-1:0] margin,
    input  logic [POOL_W-1:0] step,
    input  logic [POOL_W-1:0] max_borrow,
    input  logic [  MW_W-1:0] meas_mw,
    input  logic              meas_valid,
    input  logic              bound,
    input  logic [POOL_W-1:0] borrowed,
    input  logic [LENT_W-1:0] lent,
    input  logic [LENT_W-1:0] claim,
    input  logic [POOL_W-1:0] free,
    input  logic [POOL_W-1:0] recall,
    // Second visit cycle
    output logic              write,
    output logic [POOL_W-1:0] borrowed_next,
    output logic [LENT_W-1:0] lent_next,
    output logic [LENT_W-1:0] claim_next,
    output logic [POOL_W-1:0] free_next,
    output logic [POOL_W-1:0] recall_next,
    output logic [  POOL_W:0] free_sum,       // before truncation, for the checker
    output logic [  POOL_W:0] recall_sum,
    output logic              lend,
    output logic              borrow,
    output logic              recall_raised
);

  localparam int unsigned SUM_W = 20;  // signed differences of the first cycle
  localparam logic signed [SUM_W-1:0] TOP = SUM_W'(POOL_MAX);

  typedef enum logic [3:0] {
    MOVE_NONE,
    MOVE_DRAIN_BORROWED,
    MOVE_DRAIN_LENT,
    MOVE_PAY,
    MOVE_LEND,
    MOVE_BORROW,
    MOVE_KEEP_TAKE,  // Keep, taking back above max(H, R)
    MOVE_KEEP_LEND,  // Keep, lending a surplus up to H
    MOVE_RECALL
  } move_e;

  function automatic logic [POOL_W-1:0] clamp(logic signed [SUM_W-1:0] value);
    if (value < 0) return '0;
    if (value > TOP) return POOL_MAX;
    return value[POOL_W-1:0];
  endfunction

  // OPERANDS
  logic signed [SUM_W-1:0] p;
  logic signed [SUM_W-1:0] g;
  logic signed [SUM_W-1:0] mg;
  logic signed [SUM_W-1:0] m;
  logic signed [SUM_W-1:0] d;
  logic signed [SUM_W-1:0] x;
  logic signed [SUM_W-1:0] b;
  logic signed [SUM_W-1:0] l;
  logic signed [SUM_W-1:0] c;
  logic signed [SUM_W-1:0] f;
  logic signed [SUM_W-1:0] r;

  assign p  = SUM_W'(pwr_limit);
  assign g  = SUM_W'(floor);
  assign mg = SUM_W'(margin);
  assign m  = SUM_W'(meas_mw);
  assign d  = SUM_W'(step);
  assign x  = SUM_W'(max_borrow);
  assign b  = SUM_W'(borrowed);
  assign l  = SUM_W'(lent);
  assign c  = SUM_W'(claim);
  assign f  = SUM_W'(free);
  assign r  = SUM_W'(recall);

  // DIFFERENCES
  // Each is one sum of registered operands, so that no add waits for another. The terms in G - E
  // stand for the target T of a short recall, those in Lt for every other target.
  logic signed [SUM_W-1:0] want_sum;  // E - POOL_MARGIN - M
  logic signed [SUM_W-1:0] surplus_sum;  // S
  logic signed [SUM_W-1:0] room;  // H - F
  logic signed [SUM_W-1:0] over_room;  // F - H
  logic signed [SUM_W-1:0] room_less_borrowed;  // H - F - B
  logic signed [SUM_W-1:0] return_over_top;  // F + B - 8191
  logic signed [SUM_W-1:0] free_over_recall;  // F - R + C
  logic signed [SUM_W-1:0] above_floor;  // E - G
  // A short target G - E lies below Lt, so only its low bits are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] below_floor;  // G - E
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] floor_gap;  // G - E - Lt
  logic signed [SUM_W-1:0] short_less_claim;  // G - E - C
  logic signed [SUM_W-1:0] step_less_short;
  logic signed [SUM_W-1:0] free_less_short;
  logic signed [SUM_W-1:0] recall_less_short;
  logic signed [SUM_W-1:0] recall_short_less_claim;  // R + G - E - C
  logic signed [SUM_W-1:0] lent_less_claim;
  logic signed [SUM_W-1:0] recall_lent_less_claim;  // R + Lt - C
  logic signed [SUM_W-1:0] step_less_lent;
  logic signed [SUM_W-1:0] free_less_lent;
  logic signed [SUM_W-1:0] recall_less_lent;
  logic signed [SUM_W-1:0] claim_less_step;
  logic signed [SUM_W-1:0] claim_less_free;
  logic signed [SUM_W-1:0] recall_less_step;
  logic signed [SUM_W-1:0] recall_less_free;
  logic signed [SUM_W-1:0] free_less_recall;
  logic signed [SUM_W-1:0] recall_less_claim;
  logic signed [SUM_W-1:0] limit_less_borrowed;  // X - B
  logic signed [SUM_W-1:0] claim_over_recall;  // C - R + 8191
  logic signed [SUM_W-1:0] claim_over_top;  // C + 8191

  always_comb begin
    want_sum                = p + b - l - mg - m;
    surplus_sum             = p + b - l - (mg <<< 1) - m;
    room                    = TOP - d - f;
    over_room               = f + d - TOP;
    room_less_borrowed      = TOP - d - f - b;
    return_over_top         = f + b - TOP;
    free_over_recall        = f - r + c;
    above_floor             = p + b - l - g;
    below_floor             = g - p - b + l;
    floor_gap               = g - p - b;
    short_less_claim        = g - p - b + l - c;
    step_less_short         = d - g + p + b - l;
    free_less_short         = f - g + p + b - l;
    recall_less_short       = r - g + p + b - l;
    recall_short_less_claim = r + g - p - b + l - c;
    lent_less_claim         = l - c;
    recall_lent_less_claim  = r + l - c;
    step_less_lent          = d - l;
    free_less_lent          = f - l;
    recall_less_lent        = r - l;
    claim_less_step         = c - d;
    claim_less_free         = c - f;
    recall_less_step        = r - d;
    recall_less_free        = r - f;
    free_less_recall        = f - r;
    recall_less_claim       = r - c;
    limit_less_borrowed     = x - b;
    claim_over_recall       = c - r + TOP;
    claim_over_top          = c + TOP;
  end

  // CASE OF THE VISIT
  logic  wants;
  logic  surplus;
  logic  short_now;
  logic  drain;
  logic  full;  // F > max(H, R - min(C, R))
  move_e move;

  assign surplus   = meas_valid && surplus_sum > 0;
  assign wants     = meas_valid && bound && want_sum <= 0;
  assign short_now = above_floor < 0;
  assign drain     = !enable && (borrowed != '0 || lent != '0);
  assign full      = over_room > 0 && free_over_recall > 0;

  always_comb begin
    if (!enable) begin
      if (!drain) move = MOVE_NONE;
      else if (borrowed != '0) move = MOVE_DRAIN_BORROWED;
      else move = MOVE_DRAIN_LENT;
    end else if (borrowed != '0 && recall > free) move = MOVE_PAY;
    else if (lent == '0 && surplus) move = MOVE_LEND;
    else if (lent == '0 && wants && recall <= free) move = MOVE_BORROW;
    else if (lent != '0 && !wants && !short_now) move = full ? MOVE_KEEP_TAKE : MOVE_KEEP_LEND;
    else if (lent != '0) move = MOVE_RECALL;
    else move = MOVE_NONE;
  end

  // RECALL TARGET AND ITS RELATIONS
  // y = min(D, T, F) is only known in the second cycle, so every comparison with it is made here
  // against each of its three terms.
  logic                     use_short;
  logic        [LENT_W-1:0] target;
  logic signed [ SUM_W-1:0] target_less_claim;
  logic signed [ SUM_W-1:0] recall_target_less_claim;
  logic                     target_le_step;
  logic                     target_le_free;
  logic                     recall_ge_target;
  logic                     claim_covers;  // C >= y
  logic                     recall_covers;  // R >= y
  logic                     take_is_target;  // y = T
  logic                     take_zero;  // y = 0
  logic                     recall_ge_claim;
  logic        [POOL_W-1:0] recall_left;  // max(R - C, 0)
  logic                     missing;  // T - y - C after the take is above 0
  logic                     recall_full;  // R stays at 8191, so the claim cannot grow
  logic signed [ SUM_W-1:0] grow_base;
  logic                     grow_less_take;
  logic signed [ SUM_W-1:0] cap_base;
  logic                     cap_less_take;

  always_comb begin
    use_short = move == MOVE_RECALL && !wants && floor_gap < 0;
    if (use_short) begin
      target                   = below_floor[LENT_W-1:0];
      target_less_claim        = short_less_claim;
      recall_target_less_claim = recall_short_less_claim;
      target_le_step           = step_less_short >= 0;
      target_le_free           = free_less_short >= 0;
      recall_ge_target         = recall_less_short >= 0;
    end else begin
      target                   = lent;
      target_less_claim        = lent_less_claim;
      recall_target_less_claim = recall_lent_less_claim;
      target_le_step           = step_less_lent >= 0;
      target_le_free           = free_less_lent >= 0;
      recall_ge_target         = recall_less_lent >= 0;
    end

    claim_covers    = claim_less_step >= 0 || target_less_claim <= 0 || claim_less_free >= 0;
    recall_covers   = recall_less_step >= 0 || recall_ge_target || recall_less_free >= 0;
    take_is_target  = target_le_step && target_le_free;
    take_zero       = step == '0 || target == '0 || free == '0;
    recall_ge_claim = recall_less_claim >= 0;
    recall_left     = recall_ge_claim ? recall_less_claim[POOL_W-1:0] : '0;
    missing         = claim_covers ? target_less_claim > 0 : !take_is_target;
    recall_full     = recall == POOL_MAX && (claim == '0 || take_zero);

    // R after the take plus what is still missing, and the claim when R reaches 8191
    if (claim_covers && !recall_covers) begin
      grow_base      = target_less_claim;
      grow_less_take = 1'b0;
      cap_base       = claim_over_top;
      cap_less_take  = 1'b1;
    end else begin
      grow_base = (claim_covers || recall_ge_claim) ? recall_target_less_claim : SUM_W'(target);
      grow_less_take = 1'b1;
      cap_base = (claim_covers || recall_ge_claim) ? claim_over_recall : TOP;
      cap_less_take = 1'b0;
    end
  end

  // ROOM FOR A RETURN
  // U - F = min(8191 - F, max(H - F, B)), picked by the signs of two sums of the first cycle
  // rather than by a compare of H - F with B after it.
  logic [POOL_W-1:0] return_room;

  always_comb begin
    if (room_less_borrowed >= 0) return_room = clamp(room);
    else if (return_over_top > 0) return_room = ~free;
    else return_room = borrowed;
  end

  // TERMS OF THE MIN
  // Every term is limited to 0..8191, which leaves the min unchanged because D is at most 8191.
  logic [POOL_W-1:0] term_a;
  logic [POOL_W-1:0] term_b;
  logic [POOL_W-1:0] term_c;
  logic              moves;  // every term is above 0

  always_comb begin
    term_a = POOL_MAX;
    term_b = POOL_MAX;
    term_c = POOL_MAX;
    case (move)
      MOVE_DRAIN_BORROWED: begin
        term_a = borrowed;
        term_b = ~free;
      end
      MOVE_PAY: begin
        term_a = borrowed;
        term_b = clamp(recall_less_free);
      end
      // Borrowed budget goes back up to 8191, the instance's own only up to H.
      MOVE_LEND: begin
        term_a = clamp(surplus_sum);
        term_b = clamp(above_floor);
        term_c = return_room;
      end
      MOVE_KEEP_LEND: begin
        term_a = surplus ? clamp(surplus_sum) : '0;
        term_b = clamp(above_floor);
        term_c = clamp(room);
      end
      // F - max(H, R - min(C, R)) is the least of F - H and F - R + C whenever both are positive.
      MOVE_KEEP_TAKE: begin
        term_a = clamp(l);
        term_b = clamp(over_room);
        term_c = clamp(free_over_recall);
      end
      MOVE_BORROW: begin
        term_a = clamp(free_less_recall);
        term_b = clamp(limit_less_borrowed);
      end
      MOVE_DRAIN_LENT, MOVE_RECALL: begin
        term_a = clamp(SUM_W'(target));
        term_b = free;
      end
      default: term_a = '0;
    endcase
    moves = step != '0 && term_a != '0 && term_b != '0 && term_c != '0;
  end

  // FIRST CYCLE REGISTERS
  move_e                    move_q;
  logic                     write_q;
  logic        [POOL_W-1:0] step_q;
  logic        [POOL_W-1:0] term_a_q;
  logic        [POOL_W-1:0] term_b_q;
  logic        [POOL_W-1:0] term_c_q;
  logic        [POOL_W-1:0] borrowed_q;
  logic        [LENT_W-1:0] lent_q;
  logic        [LENT_W-1:0] claim_q;
  logic        [POOL_W-1:0] free_q;
  logic        [POOL_W-1:0] recall_q;
  logic        [LENT_W-1:0] target_q;
  logic                     claim_covers_q;
  logic                     recall_covers_q;
  logic                     missing_q;
  logic        [POOL_W-1:0] recall_left_q;
  logic signed [ SUM_W-1:0] grow_base_q;
  logic                     grow_less_take_q;
  logic signed [ SUM_W-1:0] cap_base_q;
  logic                     cap_less_take_q;
  logic                     lend_q;
  logic                     borrow_q;
  logic                     recall_raised_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !start) begin
      write_q         <= 1'b0;
      lend_q          <= 1'b0;
      borrow_q        <= 1'b0;
      recall_raised_q <= 1'b0;
    end else begin
      write_q <= 1'b1;
      lend_q <= (move == MOVE_LEND || move == MOVE_KEEP_LEND) && moves;
      borrow_q <= move == MOVE_BORROW && moves;
      recall_raised_q <= (move == MOVE_DRAIN_LENT || move == MOVE_RECALL) && missing &&
                         !recall_full;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_q           <= MOVE_NONE;
      step_q           <= '0;
      term_a_q         <= '0;
      term_b_q         <= '0;
      term_c_q         <= '0;
      borrowed_q       <= '0;
      lent_q           <= '0;
      claim_q          <= '0;
      free_q           <= '0;
      recall_q         <= '0;
      target_q         <= '0;
      claim_covers_q   <= 1'b0;
      recall_covers_q  <= 1'b0;
      missing_q        <= 1'b0;
      recall_left_q    <= '0;
      grow_base_q      <= '0;
      grow_less_take_q <= 1'b0;
      cap_base_q       <= '0;
      cap_less_take_q  <= 1'b0;
    end else if (start) begin
      move_q           <= move;
      step_q           <= step;
      term_a_q         <= term_a;
      term_b_q         <= term_b;
      term_c_q         <= term_c;
      borrowed_q       <= borrowed;
      lent_q           <= lent;
      claim_q          <= claim;
      free_q           <= free;
      recall_q         <= recall;
      target_q         <= target;
      claim_covers_q   <= claim_covers;
      recall_covers_q  <= recall_covers;
      missing_q        <= missing;
      recall_left_q    <= recall_left;
      grow_base_q      <= grow_base;
      grow_less_take_q <= grow_less_take;
      cap_base_q       <= cap_base;
      cap_less_take_q  <= cap_less_take;
    end
  end

  // AMOUNT MOVED
  logic [POOL_W-1:0] low_ab;
  logic [POOL_W-1:0] low_cd;
  logic [POOL_W-1:0] amount;

  assign low_ab = (step_q < term_a_q) ? step_q : term_a_q;
  assign low_cd = (term_b_q < term_c_q) ? term_b_q : term_c_q;
  assign amount = (low_ab < low_cd) ? low_ab : low_cd;

  // NEW STATE AND TOKEN
  logic signed [SUM_W-1:0] grow_sum;
  logic signed [SUM_W-1:0] borrowed_less;  // B - amount
  // A claim stays at most Lt and a lend at most PWR_LIMIT - G, so these fit in 16 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] cap_sum;
  logic signed [SUM_W-1:0] lent_rest;  // amount - B
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ POOL_W:0] free_up;
  logic        [ POOL_W:0] free_down;

  always_comb begin
    grow_sum      = grow_less_take_q ? grow_base_q - SUM_W'(amount) : grow_base_q;
    cap_sum       = cap_less_take_q ? cap_base_q - SUM_W'(amount) : cap_base_q;
    borrowed_less = SUM_W'(borrowed_q) - SUM_W'(amount);
    lent_rest     = SUM_W'(amount) - SUM_W'(borrowed_q);
    free_up       = {1'b0, free_q} + {1'b0, amount};
    free_down     = {1'b0, free_q} - {1'b0, amount};

    borrowed_next = borrowed_q;
    lent_next     = lent_q;
    claim_next    = '0;  // only a lender's moves keep a claim
    free_sum      = {1'b0, free_q};
    recall_sum    = {1'b0, recall_q};
    case (move_q)
      MOVE_DRAIN_BORROWED, MOVE_PAY: begin
        borrowed_next = borrowed_less[POOL_W-1:0];
        free_sum      = free_up;
      end
      MOVE_LEND: begin
        borrowed_next = (borrowed_less < 0) ? '0 : borrowed_less[POOL_W-1:0];
        lent_next     = (borrowed_less < 0) ? lent_rest[LENT_W-1:0] : '0;
        free_sum      = free_up;
      end
      MOVE_BORROW: begin
        borrowed_next = borrowed_q + amount;
        free_sum      = free_down;
      end
      MOVE_KEEP_LEND: begin
        lent_next  = lent_q + LENT_W'(amount);
        claim_next = '0;
        free_sum   = free_up;
        recall_sum = {1'b0, recall_left_q};
      end
      MOVE_KEEP_TAKE: begin
        lent_next  = lent_q - LENT_W'(amount);
        claim_next = '0;
        free_sum   = free_down;
        recall_sum = {1'b0, recall_left_q};
      end
      MOVE_DRAIN_LENT, MOVE_RECALL: begin
        lent_next = lent_q - LENT_W'(amount);
        free_sum  = free_down;
        if (!missing_q) begin
          claim_next = claim_covers_q ? claim_q - LENT_W'(amount) : '0;
          if (!claim_covers_q) recall_sum = {1'b0, recall_left_q};
          else if (recall_covers_q) recall_sum = {1'b0, recall_q} - {1'b0, amount};
          else recall_sum = '0;
        end else if (grow_sum > TOP) begin
          claim_next = cap_sum[LENT_W-1:0];
          recall_sum = {1'b0, POOL_MAX};
        end else begin
          claim_next = target_q - LENT_W'(amount);
          recall_sum = grow_sum[POOL_W:0];
        end
      end
      default: ;
    endcase
    free_next   = free_sum[POOL_W-1:0];
    recall_next = recall_sum[POOL_W-1:0];
  end

  assign write         = write_q;
  assign lend          = lend_q;
  assign borrow        = borrow_q;
  assign recall_raised = recall_raised_q;

endmodule
