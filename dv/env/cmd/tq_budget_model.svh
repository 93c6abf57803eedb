// ACTIVATE BUDGETS (tq_act_budget)
class tq_budget_model;
  int count[NUM_SUBCH][NUM_RANKS][NUM_BUCKETS];
  int sum_rank[NUM_SUBCH][NUM_RANKS];
  int sum_subch[NUM_SUBCH];
  int sum_chan;

  // withheld flags, the cycle each was set, the tenant it reserves a unit for and the rank and bank
  // of its activate
  bit flag[NUM_SUBCH];
  longint flag_cycle[NUM_SUBCH];
  int flag_tenant[NUM_SUBCH];
  int flag_rank[NUM_SUBCH], flag_bank[NUM_SUBCH];

  // registered permits, in force in the next cycle
  bit rank_ok[NUM_SUBCH][NUM_RANKS];
  bit min_share_ok[NUM_SUBCH][NUM_RANKS];
  bit emer_rank_ok[NUM_SUBCH][NUM_RANKS];
  int subch_allow[NUM_SUBCH];
  int chan_allow[NUM_SUBCH];
  int first_sub;

  // issue bus of the cycle; withheld is a withhold on a channel-wide headroom alone (split_out),
  // cleared a leave-out of the flag's own activate that no headroom frees (split_clear)
  int acts[NUM_SUBCH][NUM_RANKS];
  bit withheld[NUM_SUBCH];
  int withheld_tenant[NUM_SUBCH];  // tenant, rank and bank of the first such withhold in offer order
  int withheld_rank[NUM_SUBCH], withheld_bank[NUM_SUBCH];
  bit cleared[NUM_SUBCH];

  // flag clears by cause since the counts were cleared: a pass, a split_clear
  longint clears_by_pass[NUM_SUBCH], clears_by_rule[NUM_SUBCH], kept_by_withhold[NUM_SUBCH];
  bit last_clear_rule[NUM_SUBCH];  // the update of the last cycle cleared a flag by split_clear
  bit last_clear_pass[NUM_SUBCH];

  // reservations behind the permits in force: the flags at the end of the cycle before
  bit reserve[NUM_SUBCH];
  int reserve_tenant[NUM_SUBCH];

  // demand and channel headroom behind the permits in force
  int demand[NUM_SUBCH];
  int head;

  // splits where the demand exceeded the headroom, decided by a withheld flag, and by the older
  // of two flags
  longint flag_splits[NUM_SUBCH];
  longint older_splits;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (count[s, r, k]) count[s][r][k] = 0;
    foreach (sum_rank[s, r]) begin
      sum_rank[s][r] = 0;
      rank_ok[s][r] = 1'b0;
      min_share_ok[s][r] = 1'b0;
      emer_rank_ok[s][r] = 1'b0;
      acts[s][r] = 0;
    end
    foreach (flag[s]) begin
      flag[s] = 1'b0;
      flag_cycle[s] = 0;
      flag_tenant[s] = 0;
      flag_rank[s] = 0;
      flag_bank[s] = 0;
      withheld_tenant[s] = 0;
      withheld_rank[s] = 0;
      withheld_bank[s] = 0;
      cleared[s] = 1'b0;
      last_clear_rule[s] = 1'b0;
      last_clear_pass[s] = 1'b0;
      reserve[s] = 1'b0;
      reserve_tenant[s] = 0;
      subch_allow[s] = 0;
      chan_allow[s] = 0;
      sum_subch[s] = 0;
      withheld[s] = 1'b0;
      demand[s] = 0;
    end
    sum_chan = 0;
    head = 0;
    first_sub = 0;
  endfunction

  function void clear_counts();
    flag_splits = '{0, 0};
    older_splits = 0;
    clears_by_pass = '{0, 0};
    clears_by_rule = '{0, 0};
    kept_by_withhold = '{0, 0};
  endfunction

  function void passed(int s, int rank);
    acts[s][rank]++;
  endfunction

  // An activate of s and tenant u to rank r and bank b withheld on the channel or its tenant's
  // headroom alone, called in offer order
  function void held_back(int s, int u, int r = 0, int b = 0);
    if (!withheld[s]) begin
      withheld_tenant[s] = u;
      withheld_rank[s] = r;
      withheld_bank[s] = b;
    end
    withheld[s] = 1'b1;
  endfunction

  // An activate of s to rank r and bank b left out by a rule that no headroom frees
  function void split_clear(int s, int r, int b);
    if (flag[s] && flag_rank[s] == r && flag_bank[s] == b) cleared[s] = 1'b1;
  endfunction

  static function int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  // End of cycle t (numbered from 1 after reset), with the bucket of cycle t, whether it ends
  // there, the limits in force in cycle t and the tap's activate demand of cycle t
  function void end_cycle(longint t, int bucket, bit bucket_end, int rank_limit[NUM_SUBCH][NUM_RANKS],
                          int subch_limit[NUM_SUBCH], int chan_limit, int min_share, int emer_limit,
                          int demand_now[NUM_SUBCH]);
    int h;
    int share[NUM_SUBCH];

    // reservations from the flags as they were, then the flags; a pass wins over a withhold
    reserve = flag;
    reserve_tenant = flag_tenant;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int passes = 0;
      for (int r = 0; r < NUM_RANKS; r++) passes += acts[s][r];
      last_clear_rule[s] = 1'b0;
      last_clear_pass[s] = 1'b0;
      if (passes > 0) begin
        if (flag[s]) begin
          clears_by_pass[s]++;
          last_clear_pass[s] = 1'b1;
        end
        flag[s] = 1'b0;
      end else if (withheld[s] && (!flag[s] || cleared[s])) begin
        if (flag[s]) kept_by_withhold[s]++;
        else flag_cycle[s] = t;
        flag[s] = 1'b1;
        flag_tenant[s] = withheld_tenant[s];
        flag_rank[s] = withheld_rank[s];
        flag_bank[s] = withheld_bank[s];
      end else if (cleared[s]) begin
        clears_by_rule[s]++;
        last_clear_rule[s] = 1'b1;
        flag[s] = 1'b0;
      end
      cleared[s] = 1'b0;
    end

    // window sums
    sum_chan = 0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      sum_subch[s] = 0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        count[s][r][bucket] += acts[s][r];
        if (bucket_end) count[s][r][(bucket + 1) % NUM_BUCKETS] = 0;
        sum_rank[s][r] = 0;
        for (int k = 0; k < NUM_BUCKETS; k++) sum_rank[s][r] += count[s][r][k];
        sum_subch[s] += sum_rank[s][r];
        acts[s][r] = 0;
      end
      sum_chan += sum_subch[s];
      withheld[s] = 1'b0;
    end

    // permits
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        rank_ok[s][r] = sum_rank[s][r] < rank_limit[s][r];
        min_share_ok[s][r] = sum_rank[s][r] < min_share;
        emer_rank_ok[s][r] = sum_rank[s][r] < emer_limit;
      end
      subch_allow[s] = subch_limit[s] - sum_subch[s];
      if (subch_allow[s] < 0) subch_allow[s] = 0;
      subch_allow[s] = min2(2, subch_allow[s]);
    end

    // channel split, first_sub by withheld flags, else alternating
    if (flag[0] && !flag[1]) first_sub = 0;
    else if (flag[1] && !flag[0]) first_sub = 1;
    else if (flag[0] && flag[1] && flag_cycle[0] != flag_cycle[1])
      first_sub = flag_cycle[0] < flag_cycle[1] ? 0 : 1;
    else first_sub = int'((t + 1) % 2);
    h = chan_limit - sum_chan;
    if (h < 0) h = 0;
    if (h > 2 * NUM_PASS) h = 2 * NUM_PASS;
    head = h;
    demand = demand_now;
    foreach (demand[s]) if (reserve[s] && demand[s] < 1) demand[s] = 1;
    tq_split(h, demand, first_sub, share);
    if (demand[0] + demand[1] > h && demand[0] > 0 && demand[1] > 0 && flag[first_sub]) begin
      flag_splits[first_sub]++;
      if (flag[1-first_sub]) older_splits++;
    end
    chan_allow = share;
  endfunction
endclass
