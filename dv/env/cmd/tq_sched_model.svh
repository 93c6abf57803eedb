`include "tq_ref_guard_model.svh"

// BANK AND RANK STATE OF ONE SUBCHANNEL AS THE SCHEDULER SEES IT
// The arrays sit in one struct so that a copy between two states is a single assignment. An
// array of another object is copied element by element, each through a counted handle.
typedef struct {
  bit         open  [NUM_RANKS][NUM_BANKS];
  int         row   [NUM_RANKS][NUM_BANKS];
  longint     act_ok[NUM_RANKS][NUM_BANKS];
  longint     pre_ok[NUM_RANKS][NUM_BANKS];
  longint     col_ok[NUM_RANKS][NUM_BANKS];
  longint     faw   [NUM_RANKS][4];
  longint     act_last[NUM_RANKS];
  longint     act_bg[NUM_RANKS][NUM_BG];
  longint     rank_ok[NUM_RANKS];
  tq_pstate_e pstate[NUM_RANKS];
  longint     rd_bg [NUM_RANKS][NUM_BG];
  longint     wr_bg [NUM_RANKS][NUM_BG];
  longint     wr_rank[NUM_RANKS];
  longint     col_last;
  int         col_rank;
  longint     rd_last;
  longint     spill_cycle;  // offer whose slot-7 two-cycle command takes slot 0 of the next
} tq_sched_data;

class tq_sched_state;
  tq_sched_data data;

  function new();
    foreach (data.open[r, b]) begin
      data.open[r][b] = 1'b0;
      data.row[r][b] = 0;
      data.act_ok[r][b] = T_PAST;
      data.pre_ok[r][b] = T_PAST;
      data.col_ok[r][b] = T_PAST;
    end
    foreach (data.rank_ok[r]) begin
      for (int k = 0; k < 4; k++) data.faw[r][k] = T_PAST;
      data.act_last[r] = T_PAST;
      data.rank_ok[r] = T_PAST;
      data.pstate[r] = PS_ACTIVE;
      data.wr_rank[r] = T_PAST;
      for (int g = 0; g < NUM_BG; g++) begin
        data.act_bg[r][g] = T_PAST;
        data.rd_bg[r][g] = T_PAST;
        data.wr_bg[r][g] = T_PAST;
      end
    end
    data.col_last = T_PAST;
    data.col_rank = 0;
    data.rd_last = T_PAST;
    data.spill_cycle = -10;
  endfunction

  function void copy_from(tq_sched_state o);
    data = o.data;
  endfunction

  static function longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Earliest DRAM clock at which c is legal after everything applied so far
  function longint earliest(tq_cmd c, tq_ddr5_timing tm);
    int r = c.rank;
    int b = c.bank();
    longint t = data.rank_ok[r];
    if (data.pstate[r] != PS_ACTIVE) return c.cls == CLS_EXIT ? t : T_NEVER;
    case (c.cls)
      CLS_ACT: begin
        if (data.open[r][b]) return T_NEVER;
        t = max2(t, data.act_ok[r][b]);
        t = max2(t, data.act_last[r] + tm.tRRD_S);
        t = max2(t, data.act_bg[r][c.bg] + tm.tRRD_L);
        t = max2(t, data.faw[r][0] + tm.tFAW);
      end
      CLS_RD, CLS_WR: begin
        if (!data.open[r][b] || data.row[r][b] != c.row) return T_NEVER;
        t = max2(t, data.col_ok[r][b]);
        t = max2(t, data.col_last + (data.col_rank == r ? tm.tCCD_S : tm.tCCD_R));
        if (c.cls == CLS_RD) begin
          t = max2(t, data.rd_bg[r][c.bg] + tm.tCCD_L);
          t = max2(t, data.wr_bg[r][c.bg] + tm.CWL + tm.tBL + tm.tWTR_L);
          t = max2(t, data.wr_rank[r] + tm.CWL + tm.tBL + tm.tWTR_S);
        end else begin
          t = max2(t, data.wr_bg[r][c.bg] + tm.tCCD_L_WR);
          t = max2(t, data.rd_last + tm.rd_to_wr());
        end
      end
      CLS_PRE_PB, CLS_PRE_AB, CLS_PRE_SB: begin
        for (int k = 0; k < NUM_BANKS; k++) if (c.scope[k] && data.open[r][k]) t = max2(t, data.pre_ok[r][k]);
      end
      CLS_REF_AB, CLS_RFM_AB, CLS_REF_SB, CLS_RFM_SB, CLS_MODE, CLS_PDE, CLS_SRE: begin
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (!c.scope[k]) continue;
          if (data.open[r][k]) return T_NEVER;
          t = max2(t, data.act_ok[r][k]);
        end
      end
      default: ;
    endcase
    return t;
  endfunction

  function void close_bank(int r, int b, longint tp, tq_ddr5_timing tm);
    data.open[r][b] = 1'b0;
    data.act_ok[r][b] = max2(data.act_ok[r][b], tp + tm.tRP);
  endfunction

  function void apply(tq_cmd c, longint t, tq_ddr5_timing tm);
    int r = c.rank;
    int b = c.bank();
    if (c.two_cycle && t % 8 == 7) data.spill_cycle = t / 8;
    case (c.cls)
      CLS_ACT: begin
        data.open[r][b] = 1'b1;
        data.row[r][b] = c.row;
        data.col_ok[r][b] = t + tm.tRCD;
        data.pre_ok[r][b] = t + tm.tRAS;
        data.act_ok[r][b] = t + tm.tRC;
        for (int k = 0; k < 3; k++) data.faw[r][k] = data.faw[r][k+1];
        data.faw[r][3] = t;
        data.act_last[r] = t;
        data.act_bg[r][c.bg] = t;
      end
      CLS_RD, CLS_WR: begin
        data.col_last = t;
        data.col_rank = r;
        if (c.cls == CLS_RD) begin
          data.rd_bg[r][c.bg] = t;
          data.rd_last = t;
          data.pre_ok[r][b] = max2(data.pre_ok[r][b], t + tm.tRTP);
        end else begin
          data.wr_bg[r][c.bg] = t;
          data.wr_rank[r] = t;
          data.pre_ok[r][b] = max2(data.pre_ok[r][b], t + tm.wr_to_pre());
        end
        if (c.ap) close_bank(r, b, data.pre_ok[r][b], tm);
      end
      CLS_PRE_PB, CLS_PRE_AB, CLS_PRE_SB: begin
        for (int k = 0; k < NUM_BANKS; k++) if (c.scope[k] && data.open[r][k]) close_bank(r, k, t, tm);
      end
      CLS_REF_AB, CLS_RFM_AB: begin
        for (int k = 0; k < NUM_BANKS; k++) data.act_ok[r][k] = max2(data.act_ok[r][k], t + tm.tRFC);
        data.rank_ok[r] = max2(data.rank_ok[r], t + tm.tRFC);
      end
      CLS_REF_SB, CLS_RFM_SB: begin
        for (int k = 0; k < NUM_BANKS; k++) if (c.scope[k]) data.act_ok[r][k] = max2(data.act_ok[r][k], t + tm.tRFCsb);
      end
      CLS_MODE: data.rank_ok[r] = max2(data.rank_ok[r], t + tm.tMRD);
      CLS_PDE: begin
        data.pstate[r] = PS_PD;
        data.rank_ok[r] = t + tm.tPD;
      end
      CLS_SRE: begin
        data.pstate[r] = PS_SR;
        data.rank_ok[r] = t + tm.tCKESR;
      end
      CLS_EXIT: begin
        if (data.pstate[r] == PS_PD) data.rank_ok[r] = t + tm.tXP;
        if (data.pstate[r] == PS_SR) begin
          data.rank_ok[r] = t + tm.tXS;
          for (int k = 0; k < NUM_BANKS; k++) data.act_ok[r][k] = max2(data.act_ok[r][k], t + tm.tXS);
        end
        data.pstate[r] = PS_ACTIVE;
      end
      default: ;
    endcase
  endfunction

  // Bank and power state only, for planning
  function void apply_plan(tq_cmd c);
    int r = c.rank;
    case (c.cls)
      CLS_ACT: begin
        data.open[r][c.bank()] = 1'b1;
        data.row[r][c.bank()] = c.row;
      end
      CLS_RD, CLS_WR: if (c.ap) data.open[r][c.bank()] = 1'b0;
      CLS_PRE_PB, CLS_PRE_AB, CLS_PRE_SB:
        for (int k = 0; k < NUM_BANKS; k++) if (c.scope[k]) data.open[r][k] = 1'b0;
      CLS_PDE: data.pstate[r] = PS_PD;
      CLS_SRE: data.pstate[r] = PS_SR;
      CLS_EXIT: data.pstate[r] = PS_ACTIVE;
      default: ;
    endcase
  endfunction

  function bit closed(int r, logic [NUM_BANKS-1:0] scope);
    for (int k = 0; k < NUM_BANKS; k++) if (scope[k] && data.open[r][k]) return 0;
    return 1;
  endfunction
endclass

// CLOSED-LOOP DDR5 SCHEDULER OF ONE SUBCHANNEL
class tq_sched;
  int sub;
  tq_cmd_cfg cfg;
  tq_ddr5_timing tm;
  int errors;

  tq_req rq[NUM_RANKS][NUM_BANKS][$];
  int last_row[NUM_RANKS][NUM_BANKS];
  bit [NUM_RANKS-1:0] hot;
  longint phase_end;

  tq_sched_state done_st = new();   // accepted commands
  tq_sched_state time_st = new();   // accepted and in flight
  tq_sched_state plan_st = new();   // everything planned, bank and power state only
  tq_cmd plan[$];                   // not yet accepted, program order
  tq_cmd sent[longint][$];          // offers by cycle
  tq_cmd returned[$];               // left-out activates given back under rule 5

  // maintenance
  typedef enum int {DR_NONE, DR_REF, DR_RFM, DR_MODE} drain_e;
  int debt[NUM_RANKS][BANKS_PER_BG];    // accepted refreshes, boundaries in DRAM time
  int max_debt;
  longint next_ref[NUM_RANKS];
  int acts_since_rfm[NUM_RANKS];
  longint pd_until[NUM_RANKS];
  longint sr_until[NUM_RANKS];
  longint release_cycle = -1000;    // offer 1 of the block, for act_quiet
  bit traffic_on = 1'b1;
  bit enabled = 1'b0;
  bit park = 1'b0;

  // Hint sources. A mirror of the guard answers when no test has connected the ports.
  static virtual tq_cmd_if hint_vif;
  tq_ref_guard_model guard = new();
  longint guard_release = -1000;
  bit raa_aware = 1'b1;        // keep activates away from banks the mirror shows at RAAMMT
  bit follow_pullin = 1'b1;
  bit follow_powerdown = 1'b1;
  bit ignore_guard = 1'b0;     // broken scheduler: no refresh, no refresh management, no rule 5
  bit pd_by_hint[NUM_RANKS];
  int guard_refsb = 0;         // percent of guard-driven refreshes sent as same-bank refresh
  int guard_delay = 0;         // cycles after a release before the hints are heeded
  int guard_rfmsb = 0;         // percent of requested refresh management sent as same-bank
  int refsb_next[NUM_RANKS];
  int rfm_delay = 0;           // cycles hint_rfm_o stays high before refresh management is planned
  longint rfm_high[NUM_RANKS]; // first cycle of the present run of hint_rfm_o, -1 while low

  // ROW HAMMER
  // The hammer keeps requests with alternating rows queued to one or two banks of a rank, beside
  // the ordinary traffic, so each of them is activated as often as tRC allows. With follow_hot set,
  // an activate left out while hint_rh_hot_o showed its bank hot puts the bank aside: no activate
  // to it is offered for defer_cycles, for the banks set in follow_mask.
  bit hammer_on;
  int hammer_rank;
  int hammer_bank[$];
  int hammer_depth = 2;
  bit hammer_flip[NUM_BANKS];
  int hammer_row[2];
  longint n_hammer;
  bit follow_hot;
  logic [NUM_BANKS-1:0] follow_mask = '1;
  int defer_cycles = 1500;
  longint defer_until[NUM_RANKS][NUM_BANKS];
  longint defer_from[NUM_RANKS][NUM_BANKS];  // cycle of the leave-out that started the latest deferral
  longint n_deferred, n_defer_skips;

  // Planned commands of every rank, counted once per decision
  int ref_planned[NUM_RANKS][BANKS_PER_BG];
  bit ref_in_plan[NUM_RANKS];
  bit rfm_in_plan[NUM_RANKS];
  int rank_planned[NUM_RANKS];
  int bank_planned[NUM_BANKS];  // rank of the request pass only

  // statistics
  longint n_offered, n_accepted, n_left, n_replayed, n_rule5;
  longint n_urgent_ref, n_pullin_ref, n_hint_rfm, n_hint_pd, n_given_back, n_ref_refused;
  int max_offers;

  function new(int sub, tq_cmd_cfg cfg);
    this.sub = sub;
    this.cfg = cfg;
    tm = cfg.sched_tm;
    foreach (debt[r]) begin
      for (int a = 0; a < BANKS_PER_BG; a++) debt[r][a] = 0;
      next_ref[r] = cfg.ref_offset[sub][r];
      acts_since_rfm[r] = 0;
      pd_until[r] = 0;
      sr_until[r] = 0;
      pd_by_hint[r] = 1'b0;
      refsb_next[r] = 0;
      rfm_high[r] = -1;
    end
    foreach (last_row[r, b]) last_row[r][b] = $urandom_range(16'hFFFF);
    foreach (defer_until[r, b]) begin
      defer_until[r][b] = -1;
      defer_from[r][b] = -1;
    end
    foreach (hammer_flip[b]) hammer_flip[b] = 1'b0;
    hammer_row = '{16'h1234, 16'h5678};
  endfunction

  function void err(string msg);
    errors++;
    if (errors <= 20) $display("SCHED ERROR sub=%0d: %s", sub, msg);
  endfunction

  // HINTS
  function bit hint_urgent(int r);
    if (hint_vif != null) return hint_vif.hint_urgent[sub][r] === 1'b1;
    return guard.urgent(sub, r);
  endfunction

  function bit hint_pullin(int r);
    if (hint_vif != null) return hint_vif.hint_pullin[sub][r] === 1'b1;
    return guard.pullin_req(sub, r);
  endfunction

  function bit hint_rfm(int r);
    if (hint_vif != null) return hint_vif.hint_rfm[sub][r] === 1'b1;
    return guard.rfm_req(sub, r);
  endfunction

  function bit hint_hot(int r, int b);
    return hint_vif != null && hint_vif.hint_rh_hot[sub][r][b] === 1'b1;
  endfunction

  // Refresh management once hint_rfm_o has been high for rfm_delay cycles
  function bit rfm_due(int r, longint cycle, bit req);
    if (!req) begin
      rfm_high[r] = -1;
      return 1'b0;
    end
    if (rfm_high[r] < 0) rfm_high[r] = cycle;
    return cycle - rfm_high[r] >= rfm_delay;
  endfunction

  function bit deferred(tq_cmd x, longint cycle);
    return follow_hot && x.cls == CLS_ACT && cycle < defer_until[x.rank][x.bank()];
  endfunction

  function void hammer_requests();
    if (!hammer_on || !traffic_on) return;
    foreach (hammer_bank[i]) begin
      int b = hammer_bank[i];
      while (rq[hammer_rank][b].size() < hammer_depth) begin
        tq_req q = new();
        hammer_flip[b] = !hammer_flip[b];
        q.row = hammer_row[hammer_flip[b]] + b;
        q.write = 1'b0;
        q.req_class = cfg.draw_class();
        rq[hammer_rank][b].push_back(q);
        n_hammer++;
      end
    end
  endfunction

  function bit hint_pd(int r);
    if (hint_vif != null) return hint_vif.hint_powerdown[sub][r] === 1'b1;
    return 1'b0;
  endfunction

  function int ref_interval(int r);
    return tq_dram_model::dimm_hot[r / RANKS_PER_DIMM] ? cfg.trefi_cycles >> 1 : cfg.trefi_cycles;
  endfunction

  // An all-bank refresh now keeps every bank address within the pull-in limit
  function bit ref_room(int r, longint cycle);
    for (int a = 0; a < BANKS_PER_BG; a++) if (owed(r, a, cycle) - 1 < -cfg.dram_pullin) return 0;
    return 1;
  endfunction

  function bit has_rfm(int r);
    return rfm_in_plan[r];
  endfunction

  function bit raa_blocked(tq_cmd x);
    return x.cls == CLS_ACT && guard.raa[sub][x.rank][x.bank()] >= guard.raammt;
  endfunction

  // Bank address whose banks hold the highest counts in the mirror
  function int rfm_address(int r);
    int best = 0, top = -1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (guard.raa[sub][r][b] > top) begin
        top = guard.raa[sub][r][b];
        best = b % BANKS_PER_BG;
      end
    end
    return best;
  endfunction

  // Mirror of the guard, one cycle behind the ports: passes of the previous decision are applied
  // here, and a reset of the block is seen one cycle after its release.
  function void guard_advance();
    foreach (guard.hot[d]) guard.hot[d] = tq_dram_model::dimm_hot[d];
    if (release_cycle != guard_release) begin
      guard_release = release_cycle;
      guard.reset();
      foreach (guard.hot[d]) guard.hot[d] = tq_dram_model::dimm_hot[d];
    end else begin
      guard.end_cycle();
    end
  endfunction

  // REQUESTS
  function int queued();
    int n = 0;
    foreach (rq[r, b]) n += rq[r][b].size();
    return n;
  endfunction

  // Requests go to a changing subset of the ranks, so the others fall idle now and then
  function void new_requests(longint cycle);
    if (cycle >= phase_end) begin
      do hot = NUM_RANKS'($urandom) & NUM_RANKS'(cfg.rank_mask); while (hot == '0);
      if ($urandom_range(99) < 40) hot = NUM_RANKS'(cfg.rank_mask);
      phase_end = cycle + $urandom_range(800, 200);
    end
    if (!traffic_on || $urandom_range(99) >= cfg.req_rate) return;
    if (queued() > 96) return;
    repeat (cfg.req_burst) begin
      int r, b;
      tq_req q = new();
      do r = $urandom_range(NUM_RANKS - 1); while (!hot[r]);
      b = $urandom_range(NUM_BANKS - 1);
      if ($urandom_range(99) >= cfg.p_row_hit) last_row[r][b] = $urandom_range(16'hFFFF);
      q.row = last_row[r][b];
      q.write = $urandom_range(99) < cfg.p_write;
      q.req_class = cfg.draw_class();
      rq[r][b].push_back(q);
    end
  endfunction

  function bit pending();
    return plan.size() > 0 || queued() > 0 || (park && !traffic_on && !parked());
  endfunction

  function bit parked();
    for (int r = 0; r < NUM_RANKS; r++)
      if (plan_st.data.pstate[r] != PS_ACTIVE || !plan_st.closed(r, ALL_BANKS)) return 0;
    return 1;
  endfunction

  // PLANNING
  function tq_cmd add(tq_op_e op, int r, int bg = 0, int ba = 0, int row = 0, bit ap = 0);
    tq_cmd c = tq_encode(op, sub, r, bg, ba, row, ap);
    c.req_class = cfg.draw_class();
    if (tq_decode(c.ca0) != c.cls || tq_scope(c.cls, c.ca0) != c.scope || tq_two_cycle(c.ca0) != c.two_cycle)
      err($sformatf("encoder and decoder disagree on %s", c.image()));
    c.seq = tq_cmd::seq_count++;
    plan.push_back(c);
    plan_st.apply_plan(c);
    return c;
  endfunction

  // The request pass adds commands to one bank each, so the counts of the banks it has not yet
  // reached stay exact.
  function void count_banks(int r);
    foreach (bank_planned[b]) bank_planned[b] = 0;
    foreach (plan[i]) begin
      logic [NUM_BANKS-1:0] scope;
      if (plan[i].rank != r) continue;
      scope = plan[i].scope;
      foreach (bank_planned[b]) bank_planned[b] += scope[b];
    end
  endfunction

  function bit has_refresh(int r);
    return ref_in_plan[r];
  endfunction

  function int queued_rank(int r);
    int n = 0;
    for (int b = 0; b < NUM_BANKS; b++) n += rq[r][b].size();
    return n;
  endfunction

  // One pass over the plan for every rank at the start of a decision. plan_rank adds and rule 5
  // removes commands of its own rank only, and reads the counts of that rank before it adds one,
  // so the counts of each rank hold until its own plan_rank has read them. Every field read through
  // a handle costs a counted copy in Verilator, so each command is read once here.
  function void count_planned();
    foreach (ref_planned[r, a]) ref_planned[r][a] = 0;
    foreach (rank_planned[r]) begin
      ref_in_plan[r] = 1'b0;
      rfm_in_plan[r] = 1'b0;
      rank_planned[r] = 0;
    end
    foreach (plan[i]) begin
      tq_cmd c = plan[i];
      int r = c.rank;
      cmd_class_e cls = c.cls;
      tq_op_e op = c.op;
      rank_planned[r]++;
      if (cls inside {CLS_REF_AB, CLS_REF_SB}) ref_in_plan[r] = 1'b1;
      if (cls inside {CLS_RFM_AB, CLS_RFM_SB}) rfm_in_plan[r] = 1'b1;
      if (op == OP_REFAB) foreach (ref_planned[r][a]) ref_planned[r][a]++;
      else if (op == OP_REFSB) ref_planned[r][c.ba]++;
    end
  endfunction

  // Debt including boundaries not yet settled and refreshes not yet accepted
  function int owed(int r, int a, longint cycle);
    int d = debt[r][a] - ref_planned[r][a];
    for (longint b = next_ref[r]; b <= cycle; b += ref_interval(r)) d++;
    return d;
  endfunction

  function int owed_max(int r, longint cycle, output int worst);
    int m = -100;
    worst = 0;
    for (int a = 0; a < BANKS_PER_BG; a++) begin
      int d = owed(r, a, cycle);
      if (d > m) begin
        m = d;
        worst = a;
      end
    end
    return m;
  endfunction

  function void plan_rank(int r, longint cycle);
    int worst;
    int d;
    bit urgent, idle, parking, heed, g_urgent, g_pullin, g_rfm, room;
    drain_e drain = DR_NONE;
    bit all = 1'b1;
    int ba = 0;
    logic [NUM_BANKS-1:0] scope = '1;

    d = owed_max(r, cycle, worst);
    urgent = d >= cfg.sched_postpone - (cfg.ref_lazy ? 0 : 1);
    idle = queued_rank(r) == 0 && rank_planned[r] == 0;
    parking = park && !traffic_on;
    heed = !ignore_guard && cycle >= release_cycle + guard_delay;
    g_urgent = heed && hint_urgent(r);
    g_pullin = heed && follow_pullin && hint_pullin(r);
    g_rfm = rfm_due(r, cycle, heed && hint_rfm(r));
    room = ref_room(r, cycle);

    // power states
    if (plan_st.data.pstate[r] == PS_SR) begin
      if (cycle >= sr_until[r] || parking) void'(add(OP_NOP, r));
      return;
    end
    if (plan_st.data.pstate[r] == PS_PD) begin
      bit leave;
      if (pd_by_hint[r]) leave = queued_rank(r) > 0 || d >= 1 || g_urgent || g_rfm || parking;
      else leave = cycle >= pd_until[r] || d >= 1 || parking || (queued_rank(r) > 0 && $urandom_range(99) < 20);
      if (leave) begin
        void'(add(OP_NOP, r));
        pd_by_hint[r] = 1'b0;
      end
      return;
    end
    if (parking && idle && !plan_st.closed(r, ALL_BANKS)) begin
      void'(add(OP_PREAB, r));
      return;
    end

    // maintenance that needs banks closed
    // A refresh the guard asks for goes out all-bank by default, because that pays its debt at once.
    if ((g_urgent || g_pullin) && !has_refresh(r) && room) begin
      drain = DR_REF;
      if ($urandom_range(99) < guard_refsb) begin
        all = 1'b0;
        ba = refsb_next[r];
        refsb_next[r] = (refsb_next[r] + 1) % BANKS_PER_BG;
      end
      if (g_urgent) n_urgent_ref++;
      else n_pullin_ref++;
    end else if (!ignore_guard && d >= 1 &&
                 (urgent || (!cfg.ref_lazy && (idle || $urandom_range(999) < 10 * cfg.p_ref_early)))) begin
      drain = DR_REF;
      all = $urandom_range(99) >= cfg.p_refsb;
      ba = worst;
    end else if (g_rfm && !has_rfm(r) && !has_refresh(r)) begin
      drain = DR_RFM;
      all = $urandom_range(99) >= guard_rfmsb;
      ba = rfm_address(r);
      n_hint_rfm++;
    end else if (!ignore_guard && cfg.rfm_after > 0 && acts_since_rfm[r] >= cfg.rfm_after) begin
      drain = DR_RFM;
      all = $urandom_range(99) >= cfg.p_rfmsb;
      ba = $urandom_range(BANKS_PER_BG - 1);
    end else if ($urandom_range(999) < cfg.p_mode && !parking) begin
      drain = DR_MODE;
    end
    if (g_urgent && !room && !has_refresh(r)) n_ref_refused++;

    // rule 5, with unoffered activates too while the guard asks
    if (!ignore_guard) begin
      bit wanted = g_urgent || (g_rfm && (drain == DR_RFM || has_rfm(r)));
      if (drain == DR_REF || has_refresh(r) || drain == DR_RFM || has_rfm(r)) begin
        if (urgent || wanted || $urandom_range(99) < cfg.p_rule5) rule5(r, raa_aware && (g_urgent || g_rfm));
      end
    end

    // close the banks, then the maintenance command
    if (drain != DR_NONE) begin
      if (!all) begin
        scope = '0;
        for (int g = 0; g < NUM_BG; g++) scope[4*g+ba] = 1'b1;
      end
      if (!plan_st.closed(r, scope)) begin
        if ($urandom_range(99) < cfg.p_preab) begin
          if (all) void'(add(OP_PREAB, r));
          else void'(add(OP_PRESB, r, 0, ba));
        end else begin
          for (int b = 0; b < NUM_BANKS; b++)
            if (scope[b] && plan_st.data.open[r][b]) void'(add(OP_PREPB, r, b / 4, b % 4));
        end
      end
      case (drain)
        DR_REF: void'(add(all ? OP_REFAB : OP_REFSB, r, 0, ba));
        DR_RFM: begin
          void'(add(all ? OP_RFMAB : OP_RFMSB, r, 0, ba));
          acts_since_rfm[r] = 0;
        end
        default: begin
          tq_op_e modes[4] = '{OP_MRW, OP_MRR, OP_MPC, OP_VREF};
          void'(add(modes[$urandom_range(3)], r));
        end
      endcase
      return;
    end

    // rare commands
    if ($urandom_range(999) < cfg.p_unknown) void'(add($urandom_range(1) ? OP_RSV1 : OP_RSV2, r));
    if ($urandom_range(999) < cfg.p_nop) void'(add(OP_NOP, r));

    // power-down and self-refresh of an idle rank
    if (idle && !parking && plan_st.closed(r, ALL_BANKS) && d <= 0) begin
      if (follow_powerdown && hint_pd(r) && !g_urgent && !g_rfm) begin
        void'(add(OP_PDE, r));
        pd_by_hint[r] = 1'b1;
        n_hint_pd++;
        return;
      end
      if ($urandom_range(999) < 10 * cfg.p_sr) begin
        void'(add(OP_SRE, r));
        sr_until[r] = cycle + $urandom_range(cfg.sr_max, cfg.sr_min);
        return;
      end
      if ($urandom_range(999) < 10 * cfg.p_pd) begin
        void'(add(OP_PDE, r));
        pd_until[r] = cycle + $urandom_range(cfg.pd_max, cfg.pd_min);
        return;
      end
    end

    // requests
    if (plan.size() >= cfg.max_plan) return;
    count_banks(r);
    for (int k = 0; k < NUM_BANKS; k++) begin
      int b = (k + int'(cycle)) % NUM_BANKS;
      tq_req q;
      if (rq[r][b].size() == 0 || bank_planned[b] >= 3) continue;
      q = rq[r][b][0];
      if (plan_st.data.open[r][b] && plan_st.data.row[r][b] == q.row) begin
        tq_cmd c;
        bit ap = $urandom_range(99) < cfg.p_ap;
        tq_op_e op = !q.write ? OP_RD : $urandom_range(99) < cfg.p_wrp ? OP_WRP : OP_WR;
        c = add(op, r, b / 4, b % 4, q.row, ap);
        c.req = rq[r][b].pop_front();
        c.req_class = q.req_class;
      end else if (plan_st.data.open[r][b]) begin
        void'(add(OP_PREPB, r, b / 4, b % 4));
      end else if (follow_hot && cycle < defer_until[r][b]) begin
        continue;
      end else begin
        tq_cmd c = add(OP_ACT, r, b / 4, b % 4, q.row);
        c.req_class = q.req_class;
        acts_since_rfm[r]++;
      end
      if (plan.size() >= cfg.max_plan) return;
    end
  endfunction

  // Rule 5: a left-out activate goes back to the queue, with the commands behind it that were
  // never offered, so the refresh can be offered first. With with_new set, activates never offered
  // go back too.
  function void rule5(int r, bit with_new = 1'b0);
    bit again = 1'b1;
    while (again) begin
      again = 1'b0;
      for (int i = 0; i < plan.size(); i++) begin
        tq_cmd a = plan[i];
        bit ok = 1'b1;
        int b;
        if (a.rank != r || a.op != OP_ACT) continue;
        if (!(a.state == ST_LEFT || (with_new && a.state == ST_NEW))) continue;
        b = a.bank();
        foreach (plan[k]) begin
          if (plan[k] == a || !plan[k].overlaps(a)) continue;
          if (plan[k].state == ST_FLIGHT) ok = 1'b0;
          if (k > i && plan[k].scope == a.scope && plan[k].state != ST_NEW) ok = 1'b0;
        end
        if (!ok) continue;
        for (int k = plan.size() - 1; k >= i; k--) begin
          if (plan[k] == a || (plan[k].overlaps(a) && plan[k].scope == a.scope)) begin
            if (plan[k].req != null) rq[r][b].push_front(plan[k].req);
            plan.delete(k);
          end
        end
        acts_since_rfm[r]--;
        if (a.state == ST_LEFT) begin
          returned.push_back(a);
          n_rule5++;
        end else begin
          n_given_back++;
        end
        rebuild_plan_state();
        again = with_new;
        break;
      end
    end
  endfunction

  function void rebuild_plan_state();
    plan_st.copy_from(done_st);
    foreach (plan[i]) plan_st.apply_plan(plan[i]);
  endfunction

  // SELECTION
  function void build_time_state(longint cycle);
    tq_cmd fl[$];
    time_st.copy_from(done_st);
    for (longint c = cycle - LATENCY; c < cycle; c++) begin
      if (!sent.exists(c)) continue;
      fl = sent[c];
      fl.sort(x) with (x.slot);
      foreach (fl[i]) if (fl[i].state == ST_FLIGHT) time_st.apply(fl[i], fl[i].when(), tm);
    end
  endfunction

  // Try to place x in this offer; returns the slot or -1
  function int place(tq_cmd x, longint cycle, ref bit [8:0] ca, ref bit col, ref bit [NUM_RANKS-1:0] act);
    longint e;
    int lo;
    int slots[$];
    if (x.cls inside {CLS_RD, CLS_WR} && col) return -1;
    if (x.cls == CLS_ACT && act[x.rank]) return -1;
    e = time_st.earliest(x, tm);
    if (e == T_NEVER) return -1;
    if (x.cls == CLS_ACT && cfg.act_quiet) begin
      longint q = 8 * release_cycle + 255;
      if (q > e) e = q;
    end
    lo = e <= 8 * cycle ? 0 : int'(e - 8 * cycle);
    if (lo > 7) return -1;
    for (int k = lo; k < 8; k++) begin
      if (ca[k]) continue;
      if (x.two_cycle && k < 7 && ca[k+1]) continue;
      slots.push_back(k);
    end
    if (slots.size() == 0) return -1;
    slots.shuffle();
    if (x.two_cycle) ca[slots[0]+1] = 1'b1;
    ca[slots[0]] = 1'b1;
    if (x.cls inside {CLS_RD, CLS_WR}) col = 1'b1;
    if (x.cls == CLS_ACT) act[x.rank] = 1'b1;
    return slots[0];
  endfunction

  function void decide(longint cycle, tq_offer o);
    tq_cmd pick[$];
    bit [8:0] ca = '0;
    bit col = 1'b0;
    bit [NUM_RANKS-1:0] act = '0;
    int want;
    bit no_overlap;
    logic [NUM_BANKS-1:0] waiting[NUM_RANKS];  // scopes of earlier commands not in flight
    logic [NUM_BANKS-1:0] flying[NUM_RANKS];  // scopes of commands in flight

    if (!enabled) return;
    new_requests(cycle);
    hammer_requests();
    count_planned();
    for (int k = 0; k < NUM_RANKS; k++) plan_rank((k + int'(cycle)) % NUM_RANKS, cycle);
    build_time_state(cycle);
    if (time_st.data.spill_cycle == cycle - 1) ca[0] = 1'b1;

    if ($urandom_range(99) < cfg.p_idle) want = 0;
    else if ($urandom_range(99) < cfg.p_full) want = cfg.density;
    else want = $urandom_range(cfg.density, 1);

    // Rules 2 to 4: nothing older on an overlapping scope waits, and a left-out command waits
    // until every overlapping command in flight has responded. The scopes are gathered per rank in
    // the same pass over the plan, because no state changes until the picks are offered. A check
    // of every earlier command for each candidate took an eighth of a throttled run.
    foreach (flying[r]) begin
      waiting[r] = '0;
      flying[r]  = '0;
    end
    foreach (plan[i]) begin
      tq_cmd x = plan[i];
      if (x.state == ST_FLIGHT) flying[x.rank] |= x.scope;
    end
    no_overlap = cfg.no_overlap;
    for (int i = 0; i < plan.size() && pick.size() < want; i++) begin
      tq_cmd x = plan[i];
      tq_cmd_state_e state = x.state;
      int r = x.rank;
      logic [NUM_BANKS-1:0] scope = x.scope;
      bit clash = 1'b0;
      bit out_of_order = (scope & waiting[r]) != '0 || (state == ST_LEFT && (scope & flying[r]) != '0);
      int slot;
      if (state != ST_FLIGHT || no_overlap) waiting[r] |= scope;
      if (!(state inside {ST_NEW, ST_LEFT})) continue;
      if (out_of_order) continue;
      if (raa_aware && !ignore_guard && raa_blocked(x)) continue;
      if (deferred(x, cycle)) begin
        n_defer_skips++;
        continue;
      end
      foreach (pick[k]) if (pick[k].overlaps_scope(r, scope)) clash = 1'b1;
      if (clash) continue;
      slot = place(x, cycle, ca, col, act);
      if (slot < 0) continue;
      x.slot = slot;
      pick.push_back(x);
    end
    if (cfg.filler && traffic_on) fill(cycle, pick, want, ca, col, act);

    if (pick.size() > 1 && $urandom_range(99) < cfg.p_shuffle) pick.shuffle();
    foreach (pick[j]) begin
      tq_cmd x = pick[j];
      if (x.state == ST_LEFT) n_replayed++;
      x.state = ST_FLIGHT;
      x.offer_cycle = cycle;
      x.pos = j;
      x.offers++;
      if (x.offers > max_offers) max_offers = x.offers;
      o.put(sub, j, x);
      n_offered++;
    end
    sent[cycle] = pick;
  endfunction

  // Throughput padding: precharges of banks that are closed and have nothing planned
  function void fill(longint cycle, ref tq_cmd pick[$], input int want, ref bit [8:0] ca,
                     ref bit col, ref bit [NUM_RANKS-1:0] act);
    int tries = 0;
    while (pick.size() < want && tries < 64) begin
      int r = $urandom_range(NUM_RANKS - 1);
      int b = $urandom_range(NUM_BANKS - 1);
      tq_cmd x;
      bit clash = 1'b0;
      int slot;
      tries++;
      if (plan_st.data.pstate[r] != PS_ACTIVE || time_st.data.pstate[r] != PS_ACTIVE || plan_st.data.open[r][b])
        continue;
      foreach (plan[i]) if (plan[i].rank == r && plan[i].scope[b]) clash = 1'b1;
      foreach (pick[k]) if (pick[k].rank == r && pick[k].scope[b]) clash = 1'b1;
      if (clash) continue;
      x = tq_encode(OP_PREPB, sub, r, b / 4, b % 4);
      slot = place(x, cycle, ca, col, act);
      if (slot < 0) continue;
      x.seq = tq_cmd::seq_count++;
      x.slot = slot;
      plan.push_back(x);
      pick.push_back(x);
    end
  endfunction

  // RESPONSES
  function void learn(longint cycle, logic [NUM_CAND-1:0] accept);
    longint oc = cycle - LATENCY;
    tq_cmd fl[$];
    guard_advance();
    if (sent.exists(oc)) begin
      fl = sent[oc];
      fl.sort(x) with (x.slot);
      foreach (fl[i]) begin
        tq_cmd x = fl[i];
        if (accept[x.pos]) commit(x, x.when());
        else begin
          x.state = ST_LEFT;
          n_left++;
          if (follow_hot && x.cls == CLS_ACT && follow_mask[x.bank()] && hint_hot(x.rank, x.bank()) &&
              cycle >= defer_until[x.rank][x.bank()]) begin
            defer_until[x.rank][x.bank()] = cycle + defer_cycles;
            defer_from[x.rank][x.bank()] = oc;
            n_deferred++;
          end
        end
      end
      sent.delete(oc);
    end
    settle_refresh(cycle);
  endfunction

  function void commit(tq_cmd x, longint t);
    x.state = ST_DONE;
    foreach (plan[i]) begin
      if (plan[i] == x) begin
        plan.delete(i);
        break;
      end
    end
    done_st.apply(x, t, tm);
    guard.passed(sub, x.cls, x.rank, x.bg, x.ba);
    n_accepted++;
    if (x.cls == CLS_REF_AB) for (int a = 0; a < BANKS_PER_BG; a++) debt[x.rank][a]--;
    if (x.cls == CLS_REF_SB) debt[x.rank][x.ba]--;
  endfunction

  // A command passed for another source: keep the bank, power and refresh state in step
  function void commit_external(tq_cmd x, longint t);
    done_st.apply(x, t, tm);
    plan_st.apply_plan(x);
    guard.passed(sub, x.cls, x.rank, x.bg, x.ba);
    if (x.cls == CLS_REF_AB) for (int a = 0; a < BANKS_PER_BG; a++) debt[x.rank][a]--;
    if (x.cls == CLS_REF_SB) debt[x.rank][x.ba]--;
  endfunction

  // Boundary b is settled once every offer before it has responded, in cycle b + 2
  function void settle_refresh(longint cycle);
    for (int r = 0; r < NUM_RANKS; r++) begin
      while (next_ref[r] + LATENCY - 1 <= cycle) begin
        if (done_st.data.pstate[r] != PS_SR) begin
          for (int a = 0; a < BANKS_PER_BG; a++) begin
            debt[r][a]++;
            if (debt[r][a] > max_debt) max_debt = debt[r][a];
            if (debt[r][a] > cfg.sched_postpone)
              err($sformatf("rank %0d refresh debt %0d above its own limit %0d", r, debt[r][a],
                            cfg.sched_postpone));
          end
        end
        next_ref[r] += ref_interval(r);
      end
    end
  endfunction

  function int in_flight();
    int n = 0;
    foreach (plan[i]) n += plan[i].state == ST_FLIGHT;
    return n;
  endfunction
endclass
