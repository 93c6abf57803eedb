// ONE ACTIVATE AS OFFERED, WITH ITS RESPONSE
class tq_act_offer;
  longint cycle;
  int sub, rank;
  bit accepted;
  bit exhausted;               // its rank's window already holds an activate
endclass

// POWER AND THERMAL ENVIRONMENT BESIDE THE COMMAND ENVIRONMENT
// Runs once per cycle after the command environment's step, at the falling edge.
class tq_pwr_env;
  tq_cmd_env env;
  virtual tq_cmd_if cvif;
  virtual tq_pwr_if pvif;
  tq_dram_power dram;
  tq_telem_model telem;
  tq_temp_model temp;
  tq_emer_driver emer;
  tq_therm_check therm;
  bit sync_hot;                // hand the predicted hot DIMMs to the DRAM and scheduler models

  longint cycle;               // cycle whose outputs were last seen
  event tick;

  // irq_o and hints
  bit irq_prev;
  longint irq_rises[$];
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] pd_prev;
  longint pd_rises[NUM_SUBCH][NUM_RANKS];
  longint pd_hint_cycles[NUM_SUBCH][NUM_RANKS];

  // leave-outs seen at the ports, by the cycle of their response
  longint act_left[$];         // response cycles with an activate left out
  int act_left_rank[$];
  int act_left_sub[$];
  longint any_left_last = -1;
  longint last_act_pass[NUM_SUBCH][NUM_RANKS];  // offer cycle
  longint acts_offered, acts_left;
  longint rank_acts[NUM_SUBCH][NUM_RANKS];  // activates on the PHY lanes
  tq_act_offer offer_log[$];
  longint source_cycle[$];     // changes of the power source, as the probe saw them
  int source_value[$];
  bit log_acts;
  int bucket_len = 64;

  // power-down hints: per response cycle, the run of cycles in which each rank was neither
  // offered anything nor asleep, and the hint seen
  typedef struct packed {
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][16:0] idle;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hint;
  } pd_rec_t;
  pd_rec_t pd_rec[$];
  longint pd_base = -1;
  int raw_idle[NUM_SUBCH][NUM_RANKS];
  bit sleep[NUM_SUBCH][NUM_RANKS];

  function new(tq_cmd_env env, virtual tq_cmd_if cvif, virtual tq_pwr_if pvif);
    this.env = env;
    this.cvif = cvif;
    this.pvif = pvif;
    dram = new(cvif);
    telem = new(pvif, dram);
    temp = new(pvif, dram);
    emer = new(pvif, env);
    therm = new();
    temp.check = therm;
    foreach (pd_rises[s, r]) begin
      pd_rises[s][r] = 0;
      pd_hint_cycles[s][r] = 0;
      last_act_pass[s][r] = -100000;
      rank_acts[s][r] = 0;
      raw_idle[s][r] = 0;
      sleep[s][r] = 1'b0;
    end
    pd_prev = '0;
  endfunction

  task run();
    forever begin
      @(env.tick);
      cycle = env.cycle - 1;
      dram.step(cycle);
      telem.step(cycle);
      temp.step(cycle);
      therm.end_cycle(cycle);
      if (sync_hot) begin
        foreach (therm.hot_now[d]) begin
          tq_dram_model::dimm_hot[d] = therm.hot_now[d];
          env.model.refg.set_temperature(d, therm.hot_now[d], 0, 0);
        end
      end
      observe();
      ->tick;
    end
  endtask

  task wait_cycles(int n);
    repeat (n) @(tick);
  endtask

  function void observe();
    tq_offer old = env.offers.exists(cycle - LATENCY) ? env.offers[cycle - LATENCY] : null;

    // power source
    if (probe_source >= 0 && (source_value.size() == 0 || source_value[$] != probe_source)) begin
      source_cycle.push_back(cycle);
      source_value.push_back(probe_source);
    end

    // interrupt line
    if (cvif.irq === 1'b1 && !irq_prev) irq_rises.push_back(cycle);
    irq_prev = cvif.irq === 1'b1;

    // hints
    foreach (pd_rises[s, r]) begin
      if (cvif.hint_powerdown[s][r] === 1'b1) begin
        pd_hint_cycles[s][r]++;
        if (!pd_prev[s][r]) pd_rises[s][r]++;
      end
    end
    check_pd(old);
    pd_prev = cvif.hint_powerdown;
    for (int s = 0; s < NUM_SUBCH; s++)
      for (int i = 0; i < NUM_PASS; i++)
        if (cvif.phy_valid[s][i] === 1'b1 && tq_decode(cvif.phy_ca0[s][i]) == CLS_ACT)
          rank_acts[s][cvif.phy_cs[s][i]]++;

    // leave-outs
    if (old == null || !cvif.rst_n) return;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int j = 0; j < NUM_CAND; j++) begin
        bit act;
        if (!old.valid[s][j]) continue;
        act = tq_decode(old.ca0[s][j]) == CLS_ACT;
        acts_offered += act;
        if (act && log_acts) begin
          tq_act_offer a = new();
          a.cycle = old.cycle;
          a.sub = s;
          a.rank = int'(old.cs[s][j]);
          a.accepted = cvif.sched_accept[s][j] === 1'b1;
          a.exhausted = old.cycle - last_act_pass[s][a.rank] < 15 * bucket_len - 2;
          offer_log.push_back(a);
        end
        if (cvif.sched_accept[s][j] === 1'b1) begin
          if (act) last_act_pass[s][old.cs[s][j]] = old.cycle;
          continue;
        end
        any_left_last = cycle;
        if (act) begin
          acts_left++;
          act_left.push_back(cycle);
          act_left_rank.push_back(int'(old.cs[s][j]));
          act_left_sub.push_back(s);
        end
      end
    end
  endfunction

  // Idle runs and sleep flags of the decision cycle before this response
  function void check_pd(tq_offer old);
    pd_rec_t rec;
    bit offered[NUM_SUBCH][NUM_RANKS];
    foreach (offered[s, r]) offered[s][r] = 1'b0;
    if (old != null)
      for (int s = 0; s < NUM_SUBCH; s++)
        for (int j = 0; j < NUM_CAND; j++)
          if (old.valid[s][j]) offered[s][old.cs[s][j]] = 1'b1;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int i = 0; i < NUM_PASS; i++) begin
        cmd_class_e cls;
        if (cvif.phy_valid[s][i] !== 1'b1) continue;
        cls = tq_decode(cvif.phy_ca0[s][i]);
        if (cls inside {CLS_PDE, CLS_SRE}) sleep[s][cvif.phy_cs[s][i]] = 1'b1;
        if (cls == CLS_EXIT) sleep[s][cvif.phy_cs[s][i]] = 1'b0;
      end
    end
    foreach (raw_idle[s, r]) begin
      if (offered[s][r] || sleep[s][r]) raw_idle[s][r] = 0;
      else if (raw_idle[s][r] < 65535) raw_idle[s][r]++;
      rec.idle[s][r] = 17'(raw_idle[s][r]);
    end
    rec.hint = cvif.hint_powerdown;
    if (pd_base < 0) pd_base = cycle;
    pd_rec.push_back(rec);
  endfunction

  // Hints of response cycles [from, to) against the thermal unit's rule, with the cap bits on
  // from decision cycle cap_on (never when negative). Returns the number of mismatches.
  function longint verify_pd(longint from, longint to, longint cap_on, int pd_idle,
                             output longint checked);
    longint bad = 0;
    checked = 0;
    for (longint c = from; c < to; c++) begin
      longint i = c - pd_base;
      longint n = c - 1;
      logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] want;
      if (i < 0 || i >= pd_rec.size()) continue;
      foreach (raw_idle[s, r]) begin
        longint count = 0;
        if (cap_on >= 0 && n >= cap_on) begin
          count = longint'(pd_rec[i].idle[s][r]);
          if (count > n - cap_on + 1) count = n - cap_on + 1;
        end
        want[s][r] = count >= pd_idle;
      end
      checked++;
      if (pd_rec[i].hint !== want) begin
        bad++;
        if (bad <= 10) $display("PWR ERROR cycle=%0d hint_powerdown %b, expected %b", c, pd_rec[i].hint, want);
      end
    end
    return bad;
  endfunction

  // Response cycle of the first activate left out at or after a cycle, -1 when none
  function longint first_act_left(longint from, output int sub, output int rank);
    foreach (act_left[i]) begin
      if (act_left[i] >= from) begin
        sub = act_left_sub[i];
        rank = act_left_rank[i];
        return act_left[i];
      end
    end
    return -1;
  endfunction

  function int irq_rise_after(longint from);
    foreach (irq_rises[i]) if (irq_rises[i] >= from) return int'(irq_rises[i]);
    return -1;
  endfunction
endclass
