// Reference models of the activate budget and the read and write credits, from their specification.
package budget_ref_pkg;
  import tq_pkg::*;

  localparam int NUM_ALL_RANKS = NUM_SUBCH * NUM_RANKS;
  localparam int TOKEN = 256;

  // One cycle of the issue bus as the models see it
  typedef struct {
    bit act[NUM_SUBCH][NUM_PASS];
    int rank[NUM_SUBCH][NUM_PASS];
    int reads[NUM_SUBCH];
    int writes[NUM_SUBCH];
    bit act_withheld[NUM_SUBCH];
    bit split_withheld[NUM_SUBCH];  // an activate withheld with chan_allow below its n
    int split_tenant[NUM_SUBCH];  // tenant of the first such activate in offer order
    int split_rank[NUM_SUBCH];  // and its rank and bank
    int split_bank[NUM_SUBCH];
    bit split_clear[NUM_SUBCH][NUM_CAND];  // activate left out by a rule no headroom frees
    int cand_rank[NUM_SUBCH][NUM_CAND];
    int cand_bank[NUM_SUBCH][NUM_CAND];
    int demand[NUM_SUBCH];  // activates of the next offer, at most 2
  } bus_t;

  // Split of a channel-wide headroom (at most 4) by the demand of the next offer
  function automatic void split_headroom(int head, int demand[NUM_SUBCH], int lead,
                                         output int allow[NUM_SUBCH]);
    int other;
    int rest;
    other = 1 - lead;
    if (demand[0] + demand[1] <= head) allow[other] = demand[other];
    else if (demand[lead] >= head) allow[other] = 0;
    else allow[other] = head - demand[lead];
    rest = head - allow[other];
    allow[lead] = (rest > 2) ? 2 : rest;
  endfunction

  // ACTIVATE BUDGET
  // The window is a list of buckets, oldest first, each holding its activates per rank.
  class act_budget_ref;
    typedef int counts_t[NUM_ALL_RANKS];

    counts_t buckets                                        [        $];
    bit      flag                                           [NUM_SUBCH];
    longint  flag_since                                     [NUM_SUBCH];
    int      flag_tenant                                    [NUM_SUBCH];
    int      flag_rank                                      [NUM_SUBCH];
    int      flag_bank                                      [NUM_SUBCH];
    longint  cycle;  // 1 in the first cycle with rst_n high

    // Permits in force in the next cycle
    bit      rank_ok                                        [NUM_SUBCH] [NUM_RANKS];
    bit      min_share_ok                                   [NUM_SUBCH] [NUM_RANKS];
    bit      emer_rank_ok                                   [NUM_SUBCH] [NUM_RANKS];
    int      subch_allow                                    [NUM_SUBCH];
    int      chan_allow                                     [NUM_SUBCH];
    int      priority_subch;
    int      headroom;
    int      reserve_raises;  // splits of a headroom in which a reservation raised a demand
    int      releases;  // flags cleared by a leave-out of their activate
    int      rearms;  // flags kept by another withhold in the cycle of such a leave-out
    int      misses;  // such leave-outs to another rank or bank while a flag is set

    function new();
      reserve_raises = 0;
      releases = 0;
      rearms = 0;
      misses = 0;
      reset();
    endfunction

    function void reset();
      counts_t empty;
      foreach (empty[i]) empty[i] = 0;
      buckets = {};
      buckets.push_back(empty);
      cycle = 0;
      foreach (flag[s]) begin
        flag[s] = 0;
        flag_since[s] = 0;
        flag_tenant[s] = 0;
        flag_rank[s] = 0;
        flag_bank[s] = 0;
        subch_allow[s] = 0;
        chan_allow[s] = 0;
        foreach (rank_ok[s][r]) begin
          rank_ok[s][r] = 0;
          min_share_ok[s][r] = 0;
          emer_rank_ok[s][r] = 0;
        end
      end
      priority_subch = 0;
      headroom = 0;
    endfunction

    function int rank_sum(int s, int r);
      int total = 0;
      foreach (buckets[b]) total += buckets[b][s*NUM_RANKS+r];
      return total;
    endfunction

    function int subch_sum(int s);
      int total = 0;
      for (int r = 0; r < NUM_RANKS; r++) total += rank_sum(s, r);
      return total;
    endfunction

    static function int clamp(int value, int low, int high);
      return (value < low) ? low : (value > high) ? high : value;
    endfunction

    function void step(bus_t bus, bit bucket_end, int rank_limit[NUM_SUBCH][NUM_RANKS],
                       int subch_limit[NUM_SUBCH], int chan_limit, int min_share, int emer_limit);
      bit passed[NUM_SUBCH];
      bit reserved[NUM_SUBCH];
      int demand[NUM_SUBCH];
      int chan_sum;
      cycle++;
      reserved = flag;

      // Count this cycle's activates
      for (int s = 0; s < NUM_SUBCH; s++) begin
        passed[s] = 0;
        for (int l = 0; l < NUM_PASS; l++) begin
          if (bus.act[s][l]) begin
            buckets[$][s*NUM_RANKS+bus.rank[s][l]]++;
            passed[s] = 1;
          end
        end
      end

      // Split flags, set by a withhold on the channel headroom and cleared by a pass or by a
      // leave-out of the remembered activate that no headroom frees
      for (int s = 0; s < NUM_SUBCH; s++) begin
        bit released;
        bit other;
        released = 0;
        other = 0;
        for (int c = 0; c < NUM_CAND; c++) begin
          if (!bus.split_clear[s][c]) continue;
          if (bus.cand_rank[s][c] == flag_rank[s] && bus.cand_bank[s][c] == flag_bank[s])
            released = 1;
          else other = 1;
        end
        if (flag[s] && other && !released) misses++;
        if (passed[s]) begin
          flag[s] = 0;
        end else if (bus.split_withheld[s] && (!flag[s] || released)) begin
          if (!flag[s]) flag_since[s] = cycle;
          else rearms++;
          flag[s] = 1;
          flag_tenant[s] = bus.split_tenant[s];
          flag_rank[s] = bus.split_rank[s];
          flag_bank[s] = bus.split_bank[s];
        end else if (flag[s] && released && !bus.split_withheld[s]) begin
          flag[s] = 0;
          releases++;
        end
      end

      // A bucket end opens an empty bucket and drops the oldest beyond 16
      if (bucket_end) begin
        counts_t empty;
        foreach (empty[i]) empty[i] = 0;
        buckets.push_back(empty);
        while (buckets.size() > NUM_BUCKETS) void'(buckets.pop_front());
      end

      // Permits of the next cycle
      chan_sum = 0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          int sum = rank_sum(s, r);
          rank_ok[s][r] = sum < rank_limit[s][r];
          min_share_ok[s][r] = sum < min_share;
          emer_rank_ok[s][r] = sum < emer_limit;
        end
        subch_allow[s] = clamp(subch_limit[s] - subch_sum(s), 0, 2);
        chan_sum += subch_sum(s);
      end
      headroom = (chan_limit > chan_sum) ? chan_limit - chan_sum : 0;

      if (flag[0] != flag[1]) priority_subch = flag[1] ? 1 : 0;
      else if (flag[0] && flag_since[0] != flag_since[1])
        priority_subch = (flag_since[0] < flag_since[1]) ? 0 : 1;
      else priority_subch = int'((cycle + 1) % 2);

      // A flag held since the last cycle reserves one activate for the replay
      demand = bus.demand;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (reserved[s] && demand[s] == 0) begin
          demand[s] = 1;
          if (headroom > 0) reserve_raises++;
        end
      end
      split_headroom((headroom > 4) ? 4 : headroom, demand, priority_subch, chan_allow);
    endfunction
  endclass

  // CREDITS
  // Index [subchannel][kind] with kind 0 read, 1 write, 2 emergency read, 3 emergency write.
  class cas_limit_ref;
    localparam int NUM_CREDITS = 4;
    localparam int RESET_CREDIT = 64 * TOKEN;
    localparam int SATURATED = -(1 << 23);  // a debt of 32,768 commands

    int credit[NUM_SUBCH][NUM_CREDITS];
    int allow[NUM_SUBCH][NUM_CREDITS];
    int deep_hits;  // updates that kept a debt deeper than the depth
    int saturated_hits;
    int emer_deep_hits;  // the same for an emergency credit in emergency
    int emer_floor_hits;  // emergency credit updates outside emergency that met the floor

    function new();
      deep_hits = 0;
      saturated_hits = 0;
      emer_deep_hits = 0;
      emer_floor_hits = 0;
      reset();
    endfunction

    function void reset();
      foreach (credit[s, k]) begin
        credit[s][k] = RESET_CREDIT;
        allow[s][k]  = 0;
      end
    endfunction

    function void step(bus_t bus, int rd_rate[NUM_SUBCH], int wr_rate[NUM_SUBCH],
                       int rd_depth[NUM_SUBCH], int wr_depth[NUM_SUBCH], int emer_rd_rate,
                       int emer_wr_rate, bit emergency);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int k = 0; k < NUM_CREDITS; k++) begin
          int passes;
          int rate;
          int depth;
          int level;
          int floor_level;
          passes = (k % 2 == 0) ? bus.reads[s] : bus.writes[s];
          depth  = (k % 2 == 0) ? rd_depth[s] : wr_depth[s];
          case (k)
            0: rate = rd_rate[s];
            1: rate = wr_rate[s];
            2: rate = emer_rd_rate;
            default: rate = emer_wr_rate;
          endcase
          // An emergency credit keeps at most depth commands of debt outside emergency
          floor_level = (k >= 2 && !emergency) ? rate - depth * TOKEN : SATURATED;
          level = credit[s][k] - TOKEN * passes + rate;
          if (level < floor_level) begin
            level = floor_level;
            if (floor_level == SATURATED) saturated_hits++;
            else emer_floor_hits++;
          end
          if (level < -depth * TOKEN) begin
            if (k < 2) deep_hits++;
            else emer_deep_hits++;
          end
          if (level > depth * TOKEN) level = depth * TOKEN;
          credit[s][k] = level;
          allow[s][k]  = (level < 0) ? 0 : (level / TOKEN > 2) ? 2 : level / TOKEN;
        end
      end
    endfunction
  endclass

endpackage
