// DRAM POWER OF THE CHANNEL, FROM THE PHY LANES
// One pJ per cycle at 320 MHz is 0.32 mW.
localparam real MW_PER_PJ_CYCLE = 0.32;

class tq_dram_power;
  virtual tq_cmd_if vif;

  // energies in pJ, per command and per rank and cycle
  int e_act = 2000, e_rd = 1200, e_wr = 1400;
  int e_ref_ab = 40000, e_ref_sb = 6000;
  int e_rfm_ab = 0, e_rfm_sb = 0;
  int bg_active = 600, bg_pd = 250, bg_sr = 60;

  tq_pstate_e ps[NUM_SUBCH][NUM_RANKS];

  // per-cycle record, index is cycle - first_cycle
  longint first_cycle = -1;
  real cum_pj[$];             // energy up to and including each cycle
  real cum_dimm_pj[NUM_DIMMS];
  real cycle_pj;              // energy of the latest cycle
  real bg_pj;                 // background energy of every cycle so far
  real dimm_cycle_pj[NUM_DIMMS];

  // tallies
  longint cmds[16];
  longint sub_cmds[NUM_SUBCH][16];
  longint state_cycles[NUM_SUBCH][NUM_RANKS][3];
  longint pde_count[NUM_SUBCH][NUM_RANKS];
  longint last_cmd_cycle[NUM_SUBCH][NUM_RANKS];

  function new(virtual tq_cmd_if vif);
    this.vif = vif;
    foreach (ps[s, r]) begin
      ps[s][r] = PS_ACTIVE;
      pde_count[s][r] = 0;
      last_cmd_cycle[s][r] = 0;
      for (int k = 0; k < 3; k++) state_cycles[s][r][k] = 0;
    end
    foreach (cmds[k]) cmds[k] = 0;
    foreach (sub_cmds[s, k]) sub_cmds[s][k] = 0;
    foreach (cum_dimm_pj[d]) cum_dimm_pj[d] = 0.0;
  endfunction

  // Weights equal to the EW_* reset values, or to what a test programs
  function void set_weights(int act, int rd, int wr, int ref_ab, int ref_sb, int active, int pd,
                            int sr);
    e_act = act;
    e_rd = rd;
    e_wr = wr;
    e_ref_ab = ref_ab;
    e_ref_sb = ref_sb;
    bg_active = active;
    bg_pd = pd;
    bg_sr = sr;
  endfunction

  function int cmd_energy(cmd_class_e cls);
    case (cls)
      CLS_ACT: return e_act;
      CLS_RD: return e_rd;
      CLS_WR: return e_wr;
      CLS_REF_AB: return e_ref_ab;
      CLS_REF_SB: return e_ref_sb;
      CLS_RFM_AB: return e_rfm_ab;
      CLS_RFM_SB: return e_rfm_sb;
      default: return 0;
    endcase
  endfunction

  function int bg_energy(tq_pstate_e p);
    case (p)
      PS_PD: return bg_pd;
      PS_SR: return bg_sr;
      default: return bg_active;
    endcase
  endfunction

  // One cycle of PHY lanes. The rank pays its old background in the cycle of a PDE, SRE or exit.
  function void step(longint cycle);
    tq_pstate_e next[NUM_SUBCH][NUM_RANKS];
    real total = 0.0;
    if (first_cycle < 0) first_cycle = cycle;
    foreach (dimm_cycle_pj[d]) dimm_cycle_pj[d] = 0.0;
    next = ps;

    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int i = 0; i < NUM_PASS; i++) begin
        cmd_class_e cls;
        int r, e;
        if (vif.phy_valid[s][i] !== 1'b1) continue;
        cls = tq_decode(vif.phy_ca0[s][i]);
        r = int'(vif.phy_cs[s][i]);
        e = cmd_energy(cls);
        cmds[int'(cls)]++;
        sub_cmds[s][int'(cls)]++;
        last_cmd_cycle[s][r] = cycle;
        total += e;
        dimm_cycle_pj[r / RANKS_PER_DIMM] += e;
        case (cls)
          CLS_PDE: begin
            next[s][r] = PS_PD;
            pde_count[s][r]++;
          end
          CLS_SRE: next[s][r] = PS_SR;
          CLS_EXIT: next[s][r] = PS_ACTIVE;
          default: ;
        endcase
      end
    end

    foreach (ps[s, r]) begin
      int e = bg_energy(ps[s][r]);
      total += e;
      bg_pj += e;
      dimm_cycle_pj[r / RANKS_PER_DIMM] += e;
      state_cycles[s][r][int'(ps[s][r])]++;
    end
    ps = next;

    cycle_pj = total;
    cum_pj.push_back((cum_pj.size() > 0 ? cum_pj[$] : 0.0) + total);
    foreach (cum_dimm_pj[d]) cum_dimm_pj[d] += dimm_cycle_pj[d];
  endfunction

  function longint last_cycle();
    return first_cycle + cum_pj.size() - 1;
  endfunction

  // Mean power in mW over cycles [from, to)
  function real mean_mw(longint from, longint to);
    longint a = from - first_cycle, b = to - first_cycle;
    real ea, eb;
    if (a < 0 || b <= a || b > cum_pj.size()) return -1.0;
    ea = a == 0 ? 0.0 : cum_pj[a-1];
    eb = cum_pj[b-1];
    return (eb - ea) / real'(b - a) * MW_PER_PJ_CYCLE;
  endfunction

  function real cycle_mw();
    return cycle_pj * MW_PER_PJ_CYCLE;
  endfunction

  function real dimm_mw(int d);
    return dimm_cycle_pj[d] * MW_PER_PJ_CYCLE;
  endfunction

  function longint rank_cycles(int s, int r, tq_pstate_e p);
    return state_cycles[s][r][int'(p)];
  endfunction
endclass
