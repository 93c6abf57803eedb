package tb_gate_pkg;
  import tq_pkg::*;
  import tq_tb_pkg::*;

  localparam int unsigned HOLD_OFFERS = 3;
  localparam int unsigned RESET_OFFERS = 3;
  localparam int unsigned AGE_EXPIRED = 4;
  localparam int unsigned NUM_OUTCOMES = 10;
  localparam int unsigned NUM_CLASSES = 16;

  typedef logic [NUM_BANKS-1:0] scope_t;

  // GATE INPUTS OF ONE CYCLE
  typedef struct {
    logic                                                              rst_n;
    cand_t [NUM_SUBCH-1:0][NUM_CAND-1:0]                               cand;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BG-1:0][FIRST_SLOT_W-1:0] first_slot;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                               rank_ok;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                               min_share_ok;
    logic [NUM_SUBCH-1:0][ALLOW_W-1:0]                                 subch_allow;
    logic [NUM_SUBCH-1:0][ALLOW_W-1:0]                                 chan_allow;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                               emer_rank_ok;
    logic [NUM_SUBCH-1:0][ALLOW_W-1:0]                                 rd_allow;
    logic [NUM_SUBCH-1:0][ALLOW_W-1:0]                                 wr_allow;
    logic [NUM_SUBCH-1:0][ALLOW_W-1:0]                                 emer_rd_allow;
    logic [NUM_SUBCH-1:0][ALLOW_W-1:0]                                 emer_wr_allow;
    logic                                                              credit_ok;
    logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0]                tenant_allow;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                               col_exempt;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]                act_block;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]                hot;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                               steer_permit;
    logic                                                              emergency;
    logic [BOUND_W-1:0]                                                starve_bound;
  } stim_t;

  // GATE OUTPUTS OF ONE CYCLE
  typedef struct {
    issue_t [NUM_SUBCH-1:0][NUM_PASS-1:0]               lane;
    outcome_e [NUM_SUBCH-1:0][NUM_CAND-1:0]             outcome;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                stalled;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                offered;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_KINDS-1:0] withheld;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_KINDS-1:0] charged;
    logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                 credit_out;
    logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                 other_out;
    logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                 tenant_out;
    logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                 split_out;
    logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                 split_clear;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                hot_pass;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                steered;
    logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                 accept;
    logic [NUM_SUBCH-1:0][NUM_PASS-1:0]                 phy_valid;
    logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0]       phy_ca0;
    logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0]       phy_ca1;
    logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0]     phy_cs;
    logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0]     phy_slot;
  } resp_t;

  // BANK SCOPE OF A COMMAND
  function automatic scope_t scope_of(cmd_class_e cls, int unsigned bg, int unsigned ba);
    scope_t scope;
    scope = '0;
    case (cls)
      CLS_ACT, CLS_RD, CLS_WR, CLS_PRE_PB: scope[bg*BANKS_PER_BG+ba] = 1'b1;
      CLS_REF_SB, CLS_RFM_SB, CLS_PRE_SB: begin
        for (int g = 0; g < NUM_BG; g++) scope[g*BANKS_PER_BG+ba] = 1'b1;
      end
      default: scope = '1;
    endcase
    return scope;
  endfunction

  function automatic bit is_two_cycle(cmd_class_e cls);
    return cls inside {CLS_ACT, CLS_RD, CLS_WR};
  endfunction

  // Throttled kind: 0 activate, 1 read, 2 write, 3 none
  function automatic int kind_of(cmd_class_e cls);
    case (cls)
      CLS_ACT: return 0;
      CLS_RD:  return 1;
      CLS_WR:  return 2;
      default: return 3;
    endcase
  endfunction

  function automatic cand_t make_cand(cmd_class_e cls, int unsigned rank, int unsigned bg,
                                      int unsigned ba, int unsigned slot);
    cand_t cand;
    cand           = '0;
    cand.valid     = 1'b1;
    cand.cls       = cls;
    cand.rank      = RANK_W'(rank);
    cand.bg        = BG_W'(bg);
    cand.ba        = BA_W'(ba);
    cand.scope     = scope_of(cls, bg, ba);
    cand.slot      = SLOT_W'(slot);
    cand.two_cycle = is_two_cycle(cls);
    cand.ca0       = CA_W'($urandom);
    cand.ca0[1]    = !cand.two_cycle;  // CA1 low: two CA words
    cand.ca1       = CA_W'($urandom);
    cand.stamp     = $urandom;
    return cand;
  endfunction

  // Every permit open, no candidate
  function automatic stim_t open_stim(logic [BOUND_W-1:0] starve_bound);
    stim_t stim;
    stim.rst_n        = 1'b1;
    stim.cand         = '0;
    stim.first_slot   = '0;
    stim.rank_ok      = '1;
    stim.min_share_ok = '0;
    stim.emer_rank_ok = '1;
    stim.credit_ok    = 1'b1;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int t = 0; t < NUM_TENANTS; t++) stim.tenant_allow[s][t] = ALLOW_W'(NUM_PASS);
    end
    stim.col_exempt   = '0;
    stim.act_block    = '0;
    stim.hot          = '0;
    stim.steer_permit = '1;
    stim.emergency    = 1'b0;
    stim.starve_bound = starve_bound;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      stim.subch_allow[s]   = ALLOW_W'(NUM_PASS);
      stim.chan_allow[s]    = ALLOW_W'(NUM_PASS);
      stim.rd_allow[s]      = ALLOW_W'(NUM_PASS);
      stim.wr_allow[s]      = ALLOW_W'(NUM_PASS);
      stim.emer_rd_allow[s] = ALLOW_W'(NUM_PASS);
      stim.emer_wr_allow[s] = ALLOW_W'(NUM_PASS);
    end
    return stim;
  endfunction

  // REFERENCE MODEL
  // The hold state is kept as the left-out scopes of the last three offers and the permits are
  // evaluated one candidate at a time, as the specification words them.
  class gate_ref;
    int unsigned high_cycles;  // cycles with rst_n high since the last cycle with it low
    scope_t left_out[NUM_SUBCH][HOLD_OFFERS][NUM_RANKS];  // index 0 is the last offer
    int unsigned age[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
    bit offered_since[NUM_SUBCH][NUM_RANKS][NUM_BANKS];  // covered by a candidate since the tick
    scope_t act_last[NUM_SUBCH][NUM_RANKS];  // activates passed in the last cycle
    int unsigned epoch_count;
    bit ticked;
    int unsigned restarts;  // ages returned to 0 at a tick for want of an offer
    int unsigned expired_restarts;

    resp_t resp;
    bit passed[NUM_SUBCH][NUM_CAND];
    resp_t registered;  // lanes and responses loaded at the end of the cycle

    function new();
      restarts = 0;
      expired_restarts = 0;
      clear();
    endfunction

    function void clear();
      high_cycles = 0;
      epoch_count = 0;
      ticked      = 0;
      foreach (left_out[s, k, r]) left_out[s][k][r] = '0;
      foreach (age[s, r, b]) age[s][r][b] = 0;
      foreach (offered_since[s, r, b]) offered_since[s][r][b] = 0;
      foreach (act_last[s, r]) act_last[s][r] = '0;
      registered.accept    = '0;
      registered.phy_valid = '0;
      registered.phy_ca0   = '0;
      registered.phy_ca1   = '0;
      registered.phy_cs    = '0;
      registered.phy_slot  = '0;
    endfunction

    function int offer_number();
      return int'(high_cycles) - 1;
    endfunction

    function bit is_held(int s, int rank, scope_t scope);
      for (int k = 0; k < HOLD_OFFERS; k++) begin
        if ((left_out[s][k][rank] & scope) != '0) return 1;
      end
      return 0;
    endfunction

    function int unsigned epoch_len(logic [BOUND_W-1:0] starve_bound);
      int unsigned len;
      len = int'(starve_bound) / 4;
      return (len == 0) ? 1 : len;
    endfunction

    // An activate to a hot bank needs the steering permit of its rank
    function bit steer_ok(const ref stim_t in, input int s, input int kind, input int rank,
                          input int bank);
      return kind != 0 || !in.hot[s][rank][bank] || in.steer_permit[s][rank];
    endfunction

    // Every activate throttle but the channel and tenant headroom and the energy credit
    function bit rest_ok(const ref stim_t in, input int s, input int rank, input int bank,
                         input int n);
      return in.rank_ok[s][rank] && int'(in.subch_allow[s]) >= n && steer_ok(
          in, s, 0, rank, bank
      ) && (!in.emergency || in.emer_rank_ok[s][rank]);
    endfunction

    // The energy credit permit is passed in, so the same rule with the credit open tells whether
    // another throttle refused the candidate on its own. An activate of tenant u is the m-th of u.
    function bit permitted(const ref stim_t in, input int s, input int kind, input int rank,
                           input int bank, input int n, input int tenant, input int m,
                           input bit credit_ok);
      bit ok;
      case (kind)
        0: begin
          ok = in.min_share_ok[s][rank] ||
               (in.rank_ok[s][rank] && int'(in.subch_allow[s]) >= n &&
                int'(in.chan_allow[s]) >= n && int'(in.tenant_allow[s][tenant]) >= m &&
                steer_ok(in, s, kind, rank, bank) && credit_ok);
          if (in.emergency) ok = ok && in.emer_rank_ok[s][rank];
        end
        1: begin
          ok = int'(in.rd_allow[s]) >= n && credit_ok;
          if (in.emergency) ok = ok && int'(in.emer_rd_allow[s]) >= n;
        end
        2: begin
          ok = int'(in.wr_allow[s]) >= n && credit_ok;
          if (in.emergency) ok = ok && int'(in.emer_wr_allow[s]) >= n;
        end
        default: ok = 1;
      endcase
      return ok;
    endfunction

    // DECISION OF ONE CYCLE
    function void decide(const ref stim_t in);
      bit in_reset;
      in_reset      = !in.rst_n || offer_number() <= int'(RESET_OFFERS);

      resp.lane     = '0;
      resp.stalled  = '0;
      resp.offered  = '0;
      resp.withheld = '0;
      resp.charged  = '0;
      resp.credit_out = '0;
      resp.other_out  = '0;
      resp.tenant_out = '0;
      resp.split_out  = '0;
      resp.split_clear = '0;
      resp.hot_pass   = '0;
      resp.steered    = '0;

      for (int s = 0; s < NUM_SUBCH; s++) begin
        int passes;
        int kind_passes[NUM_KINDS];
        bit rank_activated[NUM_RANKS];
        int tenant_passes[NUM_TENANTS];
        passes = 0;
        foreach (kind_passes[k]) kind_passes[k] = 0;
        foreach (tenant_passes[t]) tenant_passes[t] = 0;
        foreach (rank_activated[r]) rank_activated[r] = 0;

        for (int c = 0; c < NUM_CAND; c++) begin
          cand_t    cand;
          outcome_e outcome;
          scope_t   scope;
          int       rank;
          int       kind;
          int       bank;
          bit       exempt;
          bit       order_fail;
          int       tenant;
          int       n;
          int       m;

          cand = in.cand[s][c];
          rank = int'(cand.rank);
          kind = kind_of(cand.cls);
          bank = int'(cand.bg) * BANKS_PER_BG + int'(cand.ba);
          scope = scope_of(cand.cls, int'(cand.bg), int'(cand.ba));
          exempt = (kind == 3) || (kind != 0 && in.col_exempt[s][rank]);
          tenant = int'(cand.tenant);
          n = (kind < 3) ? kind_passes[kind] + 1 : 1;
          m = tenant_passes[tenant] + 1;
          passed[s][c] = 0;

          order_fail = 0;
          for (int e = 0; e < c; e++) begin
            if (in.cand[s][e].valid && int'(in.cand[s][e].rank) == rank && !passed[s][e] &&
                (scope_of(
                    in.cand[s][e].cls, int'(in.cand[s][e].bg), int'(in.cand[s][e].ba)
                ) & scope) != '0)
              order_fail = 1;
          end

          if (!cand.valid) outcome = OUT_NONE;
          else if (in_reset) outcome = OUT_RESET;
          else if (is_held(s, rank, scope)) outcome = OUT_HELD;
          else if (order_fail) outcome = OUT_ORDER;
          else if (passes >= int'(NUM_PASS)) outcome = OUT_WIDTH;
          else if (kind == 0 &&
                   (int'(cand.slot) < int'(in.first_slot[s][rank][cand.bg]) || rank_activated[rank]))
            outcome = OUT_TIMING;
          else if (kind == 0 && in.act_block[s][rank][bank]) outcome = OUT_RAA;
          else if (!exempt && !permitted(in, s, kind, rank, bank, n, tenant, m, in.credit_ok))
            outcome = (age[s][rank][bank] == AGE_EXPIRED) ? OUT_PASS_FORCED : OUT_THROTTLE;
          else outcome = OUT_PASS;

          resp.outcome[s][c] = outcome;
          if (cand.valid) resp.offered[s][rank] = 1'b1;
          if (outcome == OUT_THROTTLE) begin
            resp.stalled[s][rank] = 1'b1;
            resp.withheld[s][rank][kind] = 1'b1;
            resp.credit_out[s][c] = !in.credit_ok && (kind != 0 || !in.min_share_ok[s][rank]);
            resp.other_out[s][c] = !permitted(in, s, kind, rank, bank, n, tenant, m, 1'b1);
            if (kind == 0 && !in.min_share_ok[s][rank]) begin
              resp.tenant_out[s][c] = int'(in.tenant_allow[s][tenant]) < m;
              resp.split_out[s][c]  = (int'(in.tenant_allow[s][tenant]) < m ||
                                       int'(in.chan_allow[s]) < n) && rest_ok(in, s, rank, bank, n);
              if (!steer_ok(in, s, kind, rank, bank)) resp.steered[s][rank] = 1'b1;
            end
            if (kind == 0)
              resp.split_clear[s][c] =
                  (in.emergency && !in.emer_rank_ok[s][rank]) ||
                  (!in.min_share_ok[s][rank] && !rest_ok(in, s, rank, bank, n));
          end
          if (outcome == OUT_TIMING || outcome == OUT_RAA) resp.split_clear[s][c] = 1'b1;
          if (kind == 0 && in.hot[s][rank][bank] &&
              (outcome == OUT_PASS || outcome == OUT_PASS_FORCED))
            resp.hot_pass[s][rank] = 1'b1;

          if (outcome == OUT_PASS || outcome == OUT_PASS_FORCED) begin
            issue_t lane;
            passed[s][c]         = 1;
            lane.valid           = 1'b1;
            lane.cls             = cand.cls;
            lane.rank            = cand.rank;
            lane.bg              = cand.bg;
            lane.ba              = cand.ba;
            lane.slot            = cand.slot;
            lane.exempt          = exempt;
            lane.forced          = outcome == OUT_PASS_FORCED;
            lane.index           = CAND_W'(c);
            lane.tenant          = cand.tenant;
            resp.lane[s][passes] = lane;
            passes++;
            if (kind < 3) begin
              kind_passes[kind]++;
              resp.charged[s][rank][kind] = 1'b1;
            end
            if (kind == 0) begin
              rank_activated[rank] = 1;
              tenant_passes[tenant]++;
            end
          end
        end
      end

      // Registered outputs read 0 while rst_n is low
      resp.accept    = in.rst_n ? registered.accept : '0;
      resp.phy_valid = in.rst_n ? registered.phy_valid : '0;
      resp.phy_ca0   = in.rst_n ? registered.phy_ca0 : '0;
      resp.phy_ca1   = in.rst_n ? registered.phy_ca1 : '0;
      resp.phy_cs    = in.rst_n ? registered.phy_cs : '0;
      resp.phy_slot  = in.rst_n ? registered.phy_slot : '0;
    endfunction

    // CLOCK EDGE AT THE END OF THE CYCLE
    function void advance(const ref stim_t in);
      if (!in.rst_n) begin
        clear();
        return;
      end

      registered.accept    = '0;
      registered.phy_valid = '0;
      registered.phy_ca0   = '0;
      registered.phy_ca1   = '0;
      registered.phy_cs    = '0;
      registered.phy_slot  = '0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int c = 0; c < NUM_CAND; c++) registered.accept[s][c] = passed[s][c];
        for (int l = 0; l < NUM_PASS; l++) begin
          if (resp.lane[s][l].valid) begin
            int index;
            index = int'(resp.lane[s][l].index);
            registered.phy_valid[s][l] = 1'b1;
            registered.phy_ca0[s][l]   = in.cand[s][index].ca0;
            registered.phy_ca1[s][l]   = in.cand[s][index].ca1;
            registered.phy_cs[s][l]    = in.cand[s][index].rank;
            registered.phy_slot[s][l]  = in.cand[s][index].slot;
          end
        end
      end

      // Activates of this cycle, which the next offer must not repeat
      for (int s = 0; s < NUM_SUBCH; s++) begin
        foreach (act_last[s][r]) act_last[s][r] = '0;
        for (int l = 0; l < NUM_PASS; l++) begin
          issue_t lane;
          lane = resp.lane[s][l];
          if (lane.valid && lane.cls == CLS_ACT)
            act_last[s][lane.rank][int'(lane.bg)*BANKS_PER_BG+int'(lane.ba)] = 1'b1;
        end
      end

      // Holds
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int k = HOLD_OFFERS - 1; k > 0; k--) left_out[s][k] = left_out[s][k-1];
        foreach (left_out[s][0][r]) left_out[s][0][r] = '0;
        for (int c = 0; c < NUM_CAND; c++) begin
          cand_t cand;
          cand = in.cand[s][c];
          if (cand.valid && !passed[s][c])
            left_out[s][0][cand.rank] |= scope_of(cand.cls, int'(cand.bg), int'(cand.ba));
        end
      end

      // Starvation ages
      ticked = epoch_count + 1 >= epoch_len(in.starve_bound);
      epoch_count = ticked ? 0 : epoch_count + 1;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        int unsigned next_age[NUM_RANKS][NUM_BANKS];
        for (int c = 0; c < NUM_CAND; c++) begin
          cand_t  cand;
          scope_t scope;
          cand = in.cand[s][c];
          scope = scope_of(cand.cls, int'(cand.bg), int'(cand.ba));
          if (cand.valid) begin
            for (int b = 0; b < NUM_BANKS; b++) if (scope[b]) offered_since[s][cand.rank][b] = 1;
          end
        end
        foreach (next_age[r, b]) begin
          next_age[r][b] = age[s][r][b];
          if (ticked && age[s][r][b] >= 1 && !offered_since[s][r][b]) begin
            next_age[r][b] = 0;
            restarts++;
            if (age[s][r][b] == AGE_EXPIRED) expired_restarts++;
          end else if (ticked && age[s][r][b] >= 1 && age[s][r][b] < AGE_EXPIRED) begin
            next_age[r][b]++;
          end
          if (ticked) offered_since[s][r][b] = 0;
        end
        for (int c = 0; c < NUM_CAND; c++) begin
          cand_t cand;
          int    bank;
          cand = in.cand[s][c];
          bank = int'(cand.bg) * BANKS_PER_BG + int'(cand.ba);
          if (resp.outcome[s][c] == OUT_THROTTLE && age[s][cand.rank][bank] == 0)
            next_age[cand.rank][bank] = 1;
        end
        // A pass wins over a throttle of the same bank, which only an illegal offer can make
        for (int c = 0; c < NUM_CAND; c++) begin
          cand_t cand;
          cand = in.cand[s][c];
          if (passed[s][c] && kind_of(cand.cls) < 3)
            next_age[cand.rank][int'(cand.bg)*BANKS_PER_BG+int'(cand.ba)] = 0;
        end
        foreach (next_age[r, b]) age[s][r][b] = next_age[r][b];
      end

      if (high_cycles < 1000) high_cycles++;
    endfunction
  endclass

  // SCHEDULER THAT KEEPS THE OBLIGATIONS
  // It learns the response to offer k before it makes offer k+4, and replays left-out commands
  // after rule 4. The passes of every bank are checked to follow the queue order.
  class sched_model;
    typedef struct {
      int unsigned seq;
      cand_t       cand;
      bit          in_flight;
      bit          returned;
      int          offer;
      int          position;
    } entry_t;

    entry_t                     queue          [        $];
    logic        [NUM_CAND-1:0] responses[int];
    int                         last_seq       [NUM_RANKS] [NUM_BANKS];
    scope_t                     act_prev       [NUM_RANKS];  // activates of the last offer
    int unsigned                next_seq;
    int unsigned                passes;
    int unsigned                replays;
    int unsigned                errors;
    string                      name;

    function new(string label);
      name      = label;
      next_seq  = 0;
      passes    = 0;
      replays   = 0;
      errors    = 0;
      foreach (last_seq[r, b]) last_seq[r][b] = -1;
      foreach (act_prev[r]) act_prev[r] = '0;
    endfunction

    function void add_random();
      cmd_class_e  cls;
      int unsigned pick;
      int unsigned bank;
      entry_t      entry;
      int unsigned banks [4] = '{0, 1, 4, 11};
      pick = $urandom_range(99);
      if (pick < 25) cls = CLS_ACT;
      else if (pick < 55) cls = CLS_RD;
      else if (pick < 80) cls = CLS_WR;
      else if (pick < 90) cls = CLS_PRE_PB;
      else if (pick < 95) cls = CLS_REF_SB;
      else if (pick < 98) cls = CLS_MODE;
      else cls = CLS_REF_AB;
      bank = banks[$urandom_range(3)];
      entry.seq = next_seq++;
      entry.cand = make_cand(cls, $urandom_range(1), bank / BANKS_PER_BG, bank % BANKS_PER_BG, 0);
      entry.cand.tenant = TENANT_W'($urandom_range(2));
      entry.in_flight = 0;
      entry.returned = 0;
      entry.offer = -1;
      entry.position = -1;
      queue.push_back(entry);
    endfunction

    function void respond(int offer, logic [NUM_CAND-1:0] accept);
      responses[offer] = accept;
    endfunction

    function void error(string text);
      if (report(errors, 10)) $display("SCHED %s %s", name, text);
    endfunction

    // Responses of offers up to and including last_offer become known
    function void learn(int last_offer);
      int index;
      int done[$];
      index = 0;
      while (index < queue.size()) begin
        bit remove;
        remove = 0;
        if (queue[index].in_flight && queue[index].offer <= last_offer) begin
          if (!responses.exists(queue[index].offer)) begin
            error($sformatf("no response for offer %0d", queue[index].offer));
            queue[index].in_flight = 0;
          end else if (responses[queue[index].offer][queue[index].position]) begin
            cand_t cand;
            cand = queue[index].cand;
            for (int b = 0; b < NUM_BANKS; b++) begin
              if (cand.scope[b]) begin
                if (last_seq[cand.rank][b] > int'(queue[index].seq))
                  error($sformatf("command %0d passed after command %0d of rank %0d bank %0d",
                                  queue[index].seq, last_seq[cand.rank][b], cand.rank, b));
                last_seq[cand.rank][b] = int'(queue[index].seq);
              end
            end
            passes++;
            remove = 1;
          end else begin
            queue[index].in_flight = 0;
            queue[index].returned  = 1;
            replays++;
          end
        end
        if (remove) queue.delete(index);
        else index++;
      end
      foreach (responses[k]) begin
        if (k <= last_offer) done.push_back(k);
      end
      foreach (done[i]) responses.delete(done[i]);
    endfunction

    function void make_offer(int offer, output cand_t [NUM_CAND-1:0] cands);
      scope_t               picked   [NUM_RANKS];
      scope_t               waiting  [NUM_RANKS];
      scope_t               flight   [NUM_RANKS];
      bit                   activated[NUM_RANKS];
      logic   [NUM_SLOTS:0] busy;
      int                   count;
      cands = '0;
      busy  = '0;
      count = 0;
      foreach (picked[r]) begin
        picked[r]    = '0;
        waiting[r]   = '0;
        flight[r]    = '0;
        activated[r] = 0;
      end
      foreach (queue[i]) begin
        if (queue[i].in_flight) flight[queue[i].cand.rank] |= queue[i].cand.scope;
      end
      foreach (queue[i]) begin
        cand_t cand;
        bit    ok;
        int    slot;
        if (queue[i].in_flight) continue;
        cand = queue[i].cand;
        ok = count < NUM_CAND && (cand.scope & waiting[cand.rank]) == '0 &&
             (cand.scope & picked[cand.rank]) == '0 &&
             !(queue[i].returned && (cand.scope & flight[cand.rank]) != '0) &&
             !(cand.cls == CLS_ACT && activated[cand.rank]) &&
             !(cand.cls == CLS_ACT && (cand.scope & act_prev[cand.rank]) != '0);
        slot = -1;
        for (int k = 0; k < NUM_SLOTS && ok && slot < 0; k++) begin
          if (!busy[k] && !(cand.two_cycle && busy[k+1])) slot = k;
        end
        if (ok && slot >= 0) begin
          cand.slot  = SLOT_W'(slot);
          busy[slot] = 1'b1;
          if (cand.two_cycle) busy[slot+1] = 1'b1;
          cands[count]       = cand;
          queue[i].in_flight = 1;
          queue[i].offer     = offer;
          queue[i].position  = count;
          picked[cand.rank] |= cand.scope;
          if (cand.cls == CLS_ACT) activated[cand.rank] = 1;
          count++;
        end else begin
          waiting[cand.rank] |= cand.scope;
        end
      end
      // Rule 6: an activate that may pass now is not followed by one to its bank in the next offer
      foreach (act_prev[r]) act_prev[r] = '0;
      for (int c = 0; c < count; c++) begin
        if (cands[c].cls == CLS_ACT) act_prev[cands[c].rank] |= cands[c].scope;
      end
    endfunction
  endclass

endpackage
