// HOLD, ORDER AND WIDTH RULES
// A candidate left out of an offer is explained when a bank of its scope was left out in one of
// the three offers before (hold), an earlier candidate of the same offer and rank left out an
// overlapping scope (order), or the subchannel's passes were used up (width). The caller counts
// the offers and takes each subchannel's candidates in offer order.
class tq_leave_rules;
  longint left_at[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  int passes;
  logic [NUM_BANKS-1:0] left_scope[NUM_RANKS];

  function new();
    clear();
  endfunction

  function void clear();
    foreach (left_at[s, r, b]) left_at[s][r][b] = -100;
  endfunction

  function void start_offer();
    passes = 0;
    foreach (left_scope[r]) left_scope[r] = '0;
  endfunction

  // Returns whether a leave-out of the candidate would be explained
  function bit take(int s, int r, logic [NUM_BANKS-1:0] scope, bit accepted, longint offer);
    bit held = 1'b0, order, width;
    for (int b = 0; b < NUM_BANKS; b++)
      if (scope[b] && left_at[s][r][b] >= offer - 3 && left_at[s][r][b] < offer) held = 1'b1;
    order = (left_scope[r] & scope) != '0;
    width = passes >= NUM_PASS;
    if (accepted) passes++;
    else left_scope[r] |= scope;
    return held || order || width;
  endfunction

  function void end_offer(int s, longint offer);
    foreach (left_scope[r])
      for (int b = 0; b < NUM_BANKS; b++) if (left_scope[r][b]) left_at[s][r][b] = offer;
  endfunction
endclass
