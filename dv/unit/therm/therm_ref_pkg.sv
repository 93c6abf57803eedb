// Reference models of tq_thermal and tq_energy_est, one cycle at a time.
package therm_ref_pkg;
  import tq_pkg::*;

  localparam int RESULT_DELAY = 11;  // period end to est_valid
  localparam int CMD_RESULT_DELAY = 13;  // period end to the change of est_cmd_mw
  localparam longint ACC_MAX = (longint'(1) << 40) - 1;
  localparam longint MW_FACTOR = 20972;
  localparam int COUNT_MAX = 16'hFFFF;

  typedef enum int {
    RANK_ACTIVE,
    RANK_PD,
    RANK_SR
  } rank_state_e;

  // Expected outputs of one cycle
  typedef struct {
    bit emergency;
    bit emergency_rise;
    int step[NUM_DIMMS];
    bit step_change[NUM_DIMMS];
    bit pd_req[NUM_SUBCH][NUM_RANKS];
    bit est_valid;
    int est_mw;
    int est_cmd_mw;
  } expect_t;

  // Inputs of one cycle, as the testbench drove them
  typedef struct {
    bit     pin;
    cfg_t   cfg;
    bit     period_end;
    bit     temp_valid[NUM_DIMMS];
    int     temp[NUM_DIMMS];
    bit     temp_lost[NUM_DIMMS];
    bit     offered[NUM_SUBCH][NUM_RANKS];
    issue_t lane[NUM_SUBCH][NUM_PASS];
  } stimulus_t;

  function automatic int signed16(logic [15:0] value);
    return int'(signed'(value));
  endfunction

  // THERMAL STEP RULE
  // up and down are the highest thresholds met, without and with the hysteresis
  function automatic int next_step(int current, int sample, cfg_t cfg);
    int up;
    int down;
    int held;
    up   = 0;
    down = 0;
    for (int j = 1; j <= THERM_STEPS; j++) begin
      if (sample >= signed16(cfg.therm_up[j-1])) up = j;
      if (sample >= signed16(cfg.therm_up[j-1]) - int'(cfg.therm_hyst)) down = j;
    end
    held = (current < down) ? current : down;
    return (up > held) ? up : held;
  endfunction

  // ENERGY CONVERSION
  function automatic int convert(longint energy, longint recip);
    logic [127:0] product;
    logic [127:0] mean;
    logic [127:0] power;
    product = 128'(energy) * 128'(recip);
    mean    = product >> 32;
    power   = (mean * 128'(MW_FACTOR)) >> 16;
    return (power > 128'(16'hFFFF)) ? 16'hFFFF : int'(power);
  endfunction

  function automatic longint lane_energy(issue_t entry, cfg_t cfg);
    if (!entry.valid) return 0;
    case (entry.cls)
      CLS_ACT:    return longint'(cfg.ew_act);
      CLS_RD:     return longint'(cfg.ew_rd);
      CLS_WR:     return longint'(cfg.ew_wr);
      CLS_REF_AB: return longint'(cfg.ew_ref_ab);
      CLS_REF_SB: return longint'(cfg.ew_ref_sb);
      default:    return 0;
    endcase
  endfunction

  class therm_ref;
    // STATE
    longint since_reset;  // cycle number of the coming cycle, 1 is the first with rst_n high
    bit pins[$];  // p(1), p(2), ... of the last few cycles, newest last
    int pin_base;  // cycle of pins[0]
    bit level;
    bit rise;
    int step[NUM_DIMMS];
    bit step_change[NUM_DIMMS];
    bit asleep[NUM_SUBCH][NUM_RANKS];
    int idle[NUM_SUBCH][NUM_RANKS];
    bit pd_req[NUM_SUBCH][NUM_RANKS];
    rank_state_e rank_state[NUM_SUBCH][NUM_RANKS];
    longint acc;
    longint cmd_acc;
    longint due_cycle[$];
    int due_value[$];
    longint cmd_due_cycle[$];
    int cmd_due_value[$];
    bit est_valid;
    int est_mw;
    int est_cmd_mw;

    function new();
      reset();
    endfunction

    function void reset();
      since_reset = 1;
      pins.delete();
      pin_base = 1;
      level    = 0;
      rise     = 0;
      foreach (step[d]) begin
        step[d]        = 0;
        step_change[d] = 0;
      end
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          asleep[s][r]     = 0;
          idle[s][r]       = 0;
          pd_req[s][r]     = 0;
          rank_state[s][r] = RANK_ACTIVE;
        end
      end
      acc     = 0;
      cmd_acc = 0;
      due_cycle.delete();
      due_value.delete();
      cmd_due_cycle.delete();
      cmd_due_value.delete();
      est_valid  = 0;
      est_mw     = 0;
      est_cmd_mw = 0;
    endfunction

    // Outputs of the coming cycle, all 0 while rst_n is low
    function expect_t outputs(bit in_reset);
      expect_t e;
      e.emergency      = level;  // the qualifier flop, not gated in reset
      e.emergency_rise = !in_reset && rise;
      foreach (step[d]) begin
        e.step[d]        = in_reset ? 0 : step[d];
        e.step_change[d] = !in_reset && step_change[d];
      end
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) e.pd_req[s][r] = !in_reset && pd_req[s][r];
      end
      e.est_valid  = !in_reset && est_valid;
      e.est_mw     = in_reset ? 0 : est_mw;
      e.est_cmd_mw = in_reset ? 0 : est_cmd_mw;
      return e;
    endfunction

    // Synchronized level y(n) = p(n-2), 0 before cycle 3
    function bit synced(longint n);
      longint k;
      k = n - 2;
      if (k < 1 || k < pin_base) return 0;
      return pins[k-pin_base];
    endfunction

    // Advance by cycle n = since_reset, which has rst_n high
    function void advance(stimulus_t in);
      longint n;
      int f;
      bit all_high;
      bit all_low;
      bit next_level;
      n = since_reset;

      // Emergency
      pins.push_back(in.pin);
      if (pins.size() > 8) begin
        void'(pins.pop_front());
        pin_base++;
      end
      f        = int'(in.cfg.emer_filter) + 1;
      all_high = 1;
      all_low  = 1;
      for (int i = 0; i < f; i++) begin
        if (synced(n - i)) all_low = 0;
        else all_high = 0;
      end
      next_level = all_high ? 1 : (all_low ? 0 : level);
      rise       = next_level && !level;
      level      = next_level;

      // Steps
      foreach (step[d]) begin
        int next;
        int safe;
        safe = (int'(in.cfg.therm_safe_step) > THERM_STEPS) ? THERM_STEPS :
            int'(in.cfg.therm_safe_step);
        if (in.temp_lost[d]) next = safe;
        else if (in.temp_valid[d]) next = next_step(step[d], in.temp[d], in.cfg);
        else next = step[d];
        step_change[d] = next != step[d];
        step[d]        = next;
      end

      // Energy of this cycle, at the rank states it started with
      begin
        longint cycle_energy;
        longint cmd_energy;
        cmd_energy = 0;
        for (int s = 0; s < NUM_SUBCH; s++) begin
          for (int l = 0; l < NUM_PASS; l++) cmd_energy += lane_energy(in.lane[s][l], in.cfg);
        end
        cycle_energy = cmd_energy;
        for (int s = 0; s < NUM_SUBCH; s++) begin
          for (int r = 0; r < NUM_RANKS; r++) begin
            case (rank_state[s][r])
              RANK_PD: cycle_energy += longint'(in.cfg.bg_pd);
              RANK_SR: cycle_energy += longint'(in.cfg.bg_sr);
              default: cycle_energy += longint'(in.cfg.bg_active);
            endcase
          end
        end
        acc += cycle_energy;
        if (acc > ACC_MAX) acc = ACC_MAX;
        cmd_acc += cmd_energy;
        if (cmd_acc > ACC_MAX) cmd_acc = ACC_MAX;
        if (in.period_end) begin
          due_cycle.push_back(n + RESULT_DELAY);
          due_value.push_back(convert(acc, longint'(in.cfg.est_recip)));
          cmd_due_cycle.push_back(n + CMD_RESULT_DELAY);
          cmd_due_value.push_back(convert(cmd_acc, longint'(in.cfg.est_recip)));
          acc     = 0;
          cmd_acc = 0;
        end
      end

      // Rank states, lane 1 after lane 0
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int l = 0; l < NUM_PASS; l++) begin
          if (in.lane[s][l].valid) begin
            case (in.lane[s][l].cls)
              CLS_PDE: begin
                asleep[s][in.lane[s][l].rank]     = 1;
                rank_state[s][in.lane[s][l].rank] = RANK_PD;
              end
              CLS_SRE: begin
                asleep[s][in.lane[s][l].rank]     = 1;
                rank_state[s][in.lane[s][l].rank] = RANK_SR;
              end
              CLS_EXIT: begin
                asleep[s][in.lane[s][l].rank]     = 0;
                rank_state[s][in.lane[s][l].rank] = RANK_ACTIVE;
              end
              default: ;
            endcase
          end
        end
      end

      // Power-down requests
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          bit capped;
          capped = in.cfg.mode[MODE_PWRCAP] || in.cfg.mode[MODE_THERMAL];
          if (in.offered[s][r] || !capped || asleep[s][r]) idle[s][r] = 0;
          else if (idle[s][r] < COUNT_MAX) idle[s][r]++;
          pd_req[s][r] = idle[s][r] != 0 && idle[s][r] >= int'(in.cfg.pd_idle);
        end
      end

      // Estimate due in the coming cycle
      since_reset++;
      est_valid = 0;
      if (due_cycle.size() > 0 && due_cycle[0] == since_reset) begin
        est_valid = 1;
        est_mw    = due_value[0];
        void'(due_cycle.pop_front());
        void'(due_value.pop_front());
      end
      if (cmd_due_cycle.size() > 0 && cmd_due_cycle[0] == since_reset) begin
        est_cmd_mw = cmd_due_value[0];
        void'(cmd_due_cycle.pop_front());
        void'(cmd_due_value.pop_front());
      end
    endfunction
  endclass

endpackage
