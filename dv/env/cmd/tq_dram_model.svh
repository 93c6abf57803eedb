// DDR5 DEVICES BEHIND THE PHY, ONE PER SUBCHANNEL AND RANK
class tq_dram_model;
  tq_cmd_cfg cfg;
  tq_ddr5_timing tm;
  int errors;
  int max_report = 20;

  // banks
  bit     open  [NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  int     row   [NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  longint t_act [NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  longint t_pre [NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  longint t_rd  [NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  longint t_wr  [NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  longint t_ref [NUM_SUBCH][NUM_RANKS][NUM_BANKS];  // refresh of the bank ends

  // ranks
  longint faw   [NUM_SUBCH][NUM_RANKS][4];
  longint act_last[NUM_SUBCH][NUM_RANKS];
  longint act_bg[NUM_SUBCH][NUM_RANKS][NUM_BG];
  tq_pstate_e ps[NUM_SUBCH][NUM_RANKS];
  longint ps_t  [NUM_SUBCH][NUM_RANKS];
  longint busy  [NUM_SUBCH][NUM_RANKS];
  int     debt  [NUM_SUBCH][NUM_RANKS][BANKS_PER_BG];
  int     max_debt, min_debt;
  longint next_ref[NUM_SUBCH][NUM_RANKS];  // cycle of the next tREFI boundary

  // own rolling activate counts
  int     raa   [NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  int     raaimt = 32, raammt = 96, ref_dec = 32;
  int     max_raa;
  int     bank_max[NUM_SUBCH][NUM_RANKS][NUM_BANKS];  // largest count since clear_max()
  longint at_mmt;  // activates that met a count at RAAMMT

  // Temperature of each DIMM as the refresh rate sees it. It starts hot because the block treats
  // a DIMM with no temperature sample as hot.
  static bit dimm_hot[NUM_DIMMS] = '{default: 1'b1};

  // CA and data bus
  longint ca_free[NUM_SUBCH];
  longint col_last[NUM_SUBCH];

  // tallies, the energy estimate hooks in here
  longint count[NUM_SUBCH][16];
  longint received;

  function new(tq_cmd_cfg cfg);
    this.cfg = cfg;
    tm = cfg.dram_tm;
    foreach (open[s, r, b]) begin
      open[s][r][b] = 1'b0;
      row[s][r][b] = 0;
      t_act[s][r][b] = T_PAST;
      t_pre[s][r][b] = T_PAST;
      t_rd[s][r][b] = T_PAST;
      t_wr[s][r][b] = T_PAST;
      t_ref[s][r][b] = T_PAST;
      raa[s][r][b] = 0;
      bank_max[s][r][b] = 0;
    end
    foreach (ps[s, r]) begin
      for (int k = 0; k < 4; k++) faw[s][r][k] = T_PAST;
      act_last[s][r] = T_PAST;
      for (int g = 0; g < NUM_BG; g++) act_bg[s][r][g] = T_PAST;
      ps[s][r] = PS_ACTIVE;
      ps_t[s][r] = T_PAST;
      busy[s][r] = T_PAST;
      for (int a = 0; a < BANKS_PER_BG; a++) debt[s][r][a] = 0;
      next_ref[s][r] = cfg.ref_offset[s][r];
    end
    foreach (ca_free[s]) begin
      ca_free[s] = T_PAST;
      col_last[s] = T_PAST;
    end
    foreach (count[s, k]) count[s][k] = 0;
    max_debt = 0;
    max_raa = 0;
    min_debt = 0;
  endfunction

  // Thresholds of the DRAM's own counts, the block's programmed values in a test that changes them
  function void set_raa(int imt, int mmt, int dec);
    raaimt = imt;
    raammt = mmt;
    ref_dec = dec;
  endfunction

  function void clear_max();
    foreach (bank_max[s, r, b]) bank_max[s][r][b] = raa[s][r][b];
  endfunction

  function void err(int s, int r, longint t, string msg);
    errors++;
    if (errors <= max_report)
      $display("DRAM ERROR sub=%0d rank=%0d time=%0d: %s", s, r, t, msg);
  endfunction

  // REFRESH DEBT
  function int interval(int r);
    return dimm_hot[r / RANKS_PER_DIMM] ? cfg.trefi_cycles >> 1 : cfg.trefi_cycles;
  endfunction

  function void refresh_boundaries(longint upto_cycle);
    foreach (next_ref[s, r]) begin
      while (next_ref[s][r] <= upto_cycle) begin
        if (ps[s][r] != PS_SR) begin
          for (int a = 0; a < BANKS_PER_BG; a++) begin
            debt[s][r][a]++;
            if (debt[s][r][a] > max_debt) max_debt = debt[s][r][a];
            if (debt[s][r][a] > cfg.dram_postpone)
              err(s, r, 8 * next_ref[s][r],
                  $sformatf("refresh debt %0d of bank address %0d above the postponement limit",
                            debt[s][r][a], a));
          end
        end
        next_ref[s][r] += interval(r);
      end
    end
  endfunction

  function void refreshed(int s, int r, longint t, int a);
    debt[s][r][a]--;
    if (debt[s][r][a] < min_debt) min_debt = debt[s][r][a];
    if (debt[s][r][a] < -cfg.dram_pullin)
      err(s, r, t, $sformatf("refresh pulled in beyond the limit (debt %0d)", debt[s][r][a]));
  endfunction

  // PHY lanes of one cycle; DRAM time is taken from the offer, three cycles earlier
  function void receive(longint cycle, tq_outputs out);
    refresh_boundaries(cycle - LATENCY);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int order[$];
      for (int i = 0; i < NUM_PASS; i++) if (out.valid[s][i]) order.push_back(i);
      if (order.size() == 2 && out.slot[s][order[1]] < out.slot[s][order[0]]) order.reverse();
      foreach (order[k]) begin
        int i = order[k];
        longint t = 8 * (cycle - LATENCY) + longint'(out.slot[s][i]);
        command(s, int'(out.cs[s][i]), out.ca0[s][i], out.ca1[s][i], t);
      end
    end
  endfunction

  function bit closed_for(int s, int r, logic [NUM_BANKS-1:0] scope, longint t, string what);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!scope[b]) continue;
      if (open[s][r][b]) begin
        err(s, r, t, $sformatf("%s with bank %0d open", what, b));
        return 0;
      end
      if (t < t_pre[s][r][b] + tm.tRP) begin
        err(s, r, t, $sformatf("%s inside tRP of bank %0d", what, b));
        return 0;
      end
      if (t < t_ref[s][r][b]) begin
        err(s, r, t, $sformatf("%s while bank %0d refreshes", what, b));
        return 0;
      end
    end
    return 1;
  endfunction

  function void precharge(int s, int r, int b, longint t);
    if (!open[s][r][b]) return;
    if (t < t_act[s][r][b] + tm.tRAS) err(s, r, t, $sformatf("PRE inside tRAS of bank %0d", b));
    if (t < t_rd[s][r][b] + tm.tRTP) err(s, r, t, $sformatf("PRE inside tRTP of bank %0d", b));
    if (t < t_wr[s][r][b] + tm.wr_to_pre()) err(s, r, t, $sformatf("PRE inside tWR of bank %0d", b));
    open[s][r][b] = 1'b0;
    t_pre[s][r][b] = t;
  endfunction

  function void command(int s, int r, logic [CA_W-1:0] ca0, logic [CA_W-1:0] ca1, longint t);
    cmd_class_e cls = tq_decode(ca0);
    logic [NUM_BANKS-1:0] scope = tq_scope(cls, ca0);
    int ba = int'(ca0[CA_BA_LSB+:BA_W]);
    int bg = int'(ca0[CA_BG_LSB+:BG_W]);
    int b = 4 * bg + ba;
    bit two = tq_two_cycle(ca0);

    received++;
    tally(s, r, cls, t);

    // CA bus
    if (t < ca_free[s]) err(s, r, t, "CA bus overlap");
    ca_free[s] = t + (two ? 2 : 1);

    // power states
    if (ps[s][r] != PS_ACTIVE) begin
      if (cls != CLS_EXIT) begin
        err(s, r, t, $sformatf("%s while in %s", cls.name(), ps[s][r].name()));
        return;
      end
      if (ps[s][r] == PS_PD && t < ps_t[s][r] + tm.tPD) err(s, r, t, "power-down exit inside tPD");
      if (ps[s][r] == PS_SR && t < ps_t[s][r] + tm.tCKESR) err(s, r, t, "self-refresh exit inside tCKESR");
      busy[s][r] = t + (ps[s][r] == PS_PD ? tm.tXP : tm.tXS);
      ps[s][r] = PS_ACTIVE;
      return;
    end
    if (t < busy[s][r]) begin
      err(s, r, t, $sformatf("%s while the rank is busy until %0d", cls.name(), busy[s][r]));
      return;
    end

    case (cls)
      CLS_ACT: begin
        if (open[s][r][b]) err(s, r, t, $sformatf("ACT to open bank %0d", b));
        if (t < t_pre[s][r][b] + tm.tRP) err(s, r, t, $sformatf("ACT inside tRP of bank %0d", b));
        if (t < t_act[s][r][b] + tm.tRC) err(s, r, t, $sformatf("ACT inside tRC of bank %0d", b));
        if (t < t_ref[s][r][b]) err(s, r, t, $sformatf("ACT while bank %0d refreshes", b));
        if (t < act_last[s][r] + tm.tRRD_S)
          err(s, r, t, $sformatf("tRRD_S: ACT %0d after the last", t - act_last[s][r]));
        if (t < act_bg[s][r][bg] + tm.tRRD_L)
          err(s, r, t, $sformatf("tRRD_L: ACT %0d after the last of bank group %0d",
                                 t - act_bg[s][r][bg], bg));
        if (t < faw[s][r][0] + tm.tFAW)
          err(s, r, t, $sformatf("tFAW: fifth ACT %0d after the fourth-latest", t - faw[s][r][0]));
        if (raa[s][r][b] >= raammt) begin
          at_mmt++;
          err(s, r, t, $sformatf("ACT to bank %0d with its RAA count %0d at or above RAAMMT %0d", b,
                                 raa[s][r][b], raammt));
        end
        if (raa[s][r][b] < (1 << RAA_W) - 1) raa[s][r][b]++;
        if (raa[s][r][b] > max_raa) max_raa = raa[s][r][b];
        if (raa[s][r][b] > bank_max[s][r][b]) bank_max[s][r][b] = raa[s][r][b];
        for (int k = 0; k < 3; k++) faw[s][r][k] = faw[s][r][k+1];
        faw[s][r][3] = t;
        act_last[s][r] = t;
        act_bg[s][r][bg] = t;
        open[s][r][b] = 1'b1;
        row[s][r][b] = {ca1[11:0], ca0[5:2]};
        t_act[s][r][b] = t;
      end
      CLS_RD, CLS_WR: begin
        bit ap = !ca1[10];
        if (!open[s][r][b]) begin
          err(s, r, t, $sformatf("%s to closed bank %0d", cls.name(), b));
          return;
        end
        if (t < t_act[s][r][b] + tm.tRCD) err(s, r, t, $sformatf("%s inside tRCD of bank %0d", cls.name(), b));
        if (t < col_last[s] + tm.tCCD_S) err(s, r, t, "column commands closer than tCCD_S");
        col_last[s] = t;
        if (cls == CLS_RD) t_rd[s][r][b] = t;
        else t_wr[s][r][b] = t;
        if (ap) begin
          longint tp = cls == CLS_RD ? t + tm.tRTP : t + tm.wr_to_pre();
          if (tp < t_act[s][r][b] + tm.tRAS) tp = t_act[s][r][b] + tm.tRAS;
          open[s][r][b] = 1'b0;
          t_pre[s][r][b] = tp;
        end
      end
      CLS_PRE_PB, CLS_PRE_AB, CLS_PRE_SB: begin
        for (int k = 0; k < NUM_BANKS; k++) if (scope[k]) precharge(s, r, k, t);
      end
      CLS_REF_AB, CLS_RFM_AB, CLS_REF_SB, CLS_RFM_SB: begin
        bit all = cls inside {CLS_REF_AB, CLS_RFM_AB};
        void'(closed_for(s, r, scope, t, cls.name()));
        for (int k = 0; k < NUM_BANKS; k++)
          if (scope[k]) t_ref[s][r][k] = t + (all ? tm.tRFC : tm.tRFCsb);
        if (all) busy[s][r] = t + tm.tRFC;
        if (cls == CLS_REF_AB) for (int a = 0; a < BANKS_PER_BG; a++) refreshed(s, r, t, a);
        if (cls == CLS_REF_SB) refreshed(s, r, t, ba);
        for (int k = 0; k < NUM_BANKS; k++) begin
          int by = cls inside {CLS_RFM_AB, CLS_RFM_SB} ? raaimt : ref_dec;
          if (scope[k]) raa[s][r][k] = raa[s][r][k] > by ? raa[s][r][k] - by : 0;
        end
      end
      CLS_MODE: begin
        void'(closed_for(s, r, ALL_BANKS, t, "MODE"));
        busy[s][r] = t + tm.tMRD;
      end
      CLS_PDE, CLS_SRE: begin
        void'(closed_for(s, r, ALL_BANKS, t, cls.name()));
        ps[s][r] = cls == CLS_PDE ? PS_PD : PS_SR;
        ps_t[s][r] = t;
      end
      default: ;  // NOP and reserved encodings do nothing
    endcase
  endfunction

  // EXEMPT COMMANDS NEVER WITHHELD
  // Fed with every offer in order, with its responses and its number since the last release (0 for
  // an offer the gate never saw). A left-out exempt candidate must be explained by the reset
  // window, a hold, an earlier overlapping leave-out or the width.
  tq_leave_rules rules = new();
  longint exempt_offered, exempt_explained;

  function void exempt_check(longint cycle, tq_offer o, logic [NUM_SUBCH-1:0][NUM_CAND-1:0] accept,
                             int offer_n);
    if (offer_n == 1) rules.clear();
    if (offer_n < 1) return;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      rules.start_offer();
      for (int j = 0; j < NUM_CAND; j++) begin
        cmd_class_e cls;
        int r;
        bit explained;
        if (!o.valid[s][j]) continue;
        cls = tq_decode(o.ca0[s][j]);
        r = int'(o.cs[s][j]);
        explained = rules.take(s, r, tq_scope(cls, o.ca0[s][j]), accept[s][j], offer_n);
        if (!tq_exempt_class(cls)) continue;
        exempt_offered++;
        if (accept[s][j]) continue;
        if (offer_n <= 3 || explained) exempt_explained++;
        else err(s, r, 8 * longint'(o.cycle) + longint'(o.slot[s][j]),
                 $sformatf("%s candidate %0d of offer %0d withheld with no hold, order or width reason",
                           cls.name(), j, offer_n));
      end
      rules.end_offer(s, offer_n);
    end
  endfunction

  // Hook for the energy estimate: every command that reached the DRAM
  virtual function void tally(int s, int r, cmd_class_e cls, longint t);
    count[s][int'(cls)]++;
  endfunction

  // Every bank closed and every rank active
  function bit idle();
    foreach (open[s, r, b]) if (open[s][r][b]) return 0;
    foreach (ps[s, r]) if (ps[s][r] != PS_ACTIVE) return 0;
    return 1;
  endfunction
endclass
