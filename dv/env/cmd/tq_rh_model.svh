// ROW-HAMMER STEERING (tq_rh_steer)
// What a test can use, through env.model.rh (one cycle behind the block):
//   in_force, hot_level, gap      settings in force in the running cycle (M, H, G)
//   token[s][r], permit[s][r]     bucket and registered permit of each rank
//   n_dropped, n_steered[s][r]    dropped charges in force (RH_DROPPED), cycles with a steered
//                                 activate (RH_WITHHELD)
//   n_raa_left[s]                 candidates with outcome RAA (RAA_LEFT_OUT)
//   mmt_events                    RAAMMT reached in force: cycle, index 4s + r and bank
//   worst_interval(...)           the bound on hot passes over every interval, from the PHY
localparam int RH_PHASE_NONE = 0;
localparam int RH_PHASE_HALVE = 1;    // a release pending, the gap halved at a bucket end
localparam int RH_PHASE_RELEASE = 2;  // the gap at one cycle, the release completes
localparam int RH_PHASE_TIGHTEN = 3;  // a longer gap, a lower threshold or entry, at once
localparam int RH_PHASE_SHORTEN = 4;  // a shorter RH_GAP, halved toward it at a bucket end

// OUTCOMES OF AN ACTIVATE FOR THE COVERAGE
localparam int RH_OUT_PASS = 0;
localparam int RH_OUT_SHARE = 1;     // passed under the minimum share of its rank
localparam int RH_OUT_FORCED = 2;
localparam int RH_OUT_STEERED = 3;   // THROTTLE with steering among its causes
localparam int RH_OUT_THROTTLE = 4;  // THROTTLE by other throttles only
localparam int RH_OUT_RAA = 5;
localparam int RH_OUT_TIMING = 6;
localparam int RH_OUT_OTHER = 7;     // HELD, ORDER, WIDTH, RESET

// FUNCTIONAL COVERAGE OF ROW-HAMMER STEERING
// Sampled by the reference model, whose hot mask is compared with hint_rh_hot_o in every cycle
// and whose outcomes are compared with the responses, so the states it reaches are the block's.
class tq_rh_cov;

  // activates by hot or cold bank and outcome, 8 * hot + outcome; steering refuses only hot ones
  covergroup cg_rh_act with function sample(int hot_kind);
    cp_hot_kind: coverpoint hot_kind {
      bins cold_pass = {RH_OUT_PASS};
      bins cold_share = {RH_OUT_SHARE};
      bins cold_throttle = {RH_OUT_THROTTLE};
      bins cold_timing = {RH_OUT_TIMING};
      bins hot_pass = {8 + RH_OUT_PASS};
      bins hot_share = {8 + RH_OUT_SHARE};
      bins hot_forced = {8 + RH_OUT_FORCED};
      bins hot_steered = {8 + RH_OUT_STEERED};
      bins hot_throttle = {8 + RH_OUT_THROTTLE};
      bins hot_raa = {8 + RH_OUT_RAA};
      bins hot_timing = {8 + RH_OUT_TIMING};
    }
  endgroup

  // permit of a rank while steering is in force, its bucket at the floor and a dropped charge
  covergroup cg_rh_bucket with function sample(bit permit, bit floor, bit dropped);
    cp_permit: coverpoint permit {
      bins closed = {0};
      bins open = {1};
    }
    cp_floor: coverpoint floor {
      bins at_floor = {1};
    }
    cp_dropped: coverpoint dropped {
      bins dropped = {1};
    }
  endgroup

  // settings in force: each step of the ramp
  covergroup cg_rh_ramp with function sample(int phase);
    cp_phase: coverpoint phase {
      bins halve = {RH_PHASE_HALVE};
      bins release_done = {RH_PHASE_RELEASE};
      bins tighten = {RH_PHASE_TIGHTEN};
      bins shorten = {RH_PHASE_SHORTEN};
    }
  endgroup

  // split flag cleared by a pass of its subchannel or by split_clear on its own activate
  covergroup cg_rh_flag with function sample(int cause);
    cp_cause: coverpoint cause {
      bins pass = {0};
      bins split_clear = {1};
    }
  endgroup

  function new();
    cg_rh_act = new();
    cg_rh_bucket = new();
    cg_rh_ramp = new();
    cg_rh_flag = new();
  endfunction
endclass

class tq_rh_event;
  longint cycle;
  int index;
  int bank;
endclass

class tq_rh_model;
  bit in_force;
  int hot_level, gap;
  int timer;
  int token[NUM_SUBCH][NUM_RANKS];
  bit permit[NUM_SUBCH][NUM_RANKS];
  bit charged[NUM_SUBCH][NUM_RANKS];  // hot_pass of the running cycle

  // facts of the last update, for the coverage and the tests
  int phases[$];
  bit at_floor[NUM_SUBCH][NUM_RANKS];
  bit dropped[NUM_SUBCH][NUM_RANKS];

  // statistics since reset
  longint n_dropped;
  longint n_steered[NUM_SUBCH][NUM_RANKS];
  longint n_raa_left[NUM_SUBCH];
  tq_rh_event mmt_events[$];

  // plain hot passes on the PHY and the settings in force, by decision cycle
  longint pass_cycle[NUM_SUBCH][NUM_RANKS][$];
  longint set_cycle[$];
  bit set_force[$];
  int set_gap[$], set_burst[$];

  function new();
    reset();
  endfunction

  function void reset();
    in_force = 1'b0;
    hot_level = 64;
    gap = 64;
    timer = 0;
    foreach (token[s, r]) begin
      token[s][r] = 0;
      permit[s][r] = 1'b1;
      charged[s][r] = 1'b0;
      at_floor[s][r] = 1'b0;
      dropped[s][r] = 1'b0;
      n_steered[s][r] = 0;
    end
    foreach (n_raa_left[s]) n_raa_left[s] = 0;
    n_dropped = 0;
    mmt_events.delete();
    phases.delete();
  endfunction

  static function int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  static function int max2(int a, int b);
    return a > b ? a : b;
  endfunction

  // An activate to a hot bank of the rank passed in the running cycle
  function void charge(int s, int r);
    charged[s][r] = 1'b1;
  endfunction

  // END OF CYCLE t with the active set and the bucket end of cycle t
  function void end_cycle(tq_active_cfg cfg, bit bucket_end);
    bit mode = cfg.mode[MODE_RH_STEER];
    int burst = cfg.rh_burst;
    bit refill = timer + 1 >= gap;
    bit pending = in_force && (!mode || cfg.rh_hot > hot_level);

    // buckets, the floor from M of this cycle
    foreach (token[s, r]) begin
      int floor = in_force ? -burst : 0;
      int a = token[s][r] + (refill ? 1 : 0);
      dropped[s][r] = 1'b0;
      if (charged[s][r] && a - 1 >= floor) begin
        token[s][r] = min2(a - 1, burst);
      end else begin
        token[s][r] = min2(a, burst);
        if (charged[s][r] && in_force) begin
          dropped[s][r] = 1'b1;
          n_dropped++;
        end
      end
      charged[s][r] = 1'b0;
    end
    timer = refill ? 0 : timer + 1;

    // settings in force, first row that applies
    phases.delete();
    if (!in_force) begin
      if (mode) phases.push_back(RH_PHASE_TIGHTEN);
      in_force = mode;
      hot_level = cfg.rh_hot;
      gap = cfg.rh_gap;
    end else if (pending && gap == 1) begin
      phases.push_back(RH_PHASE_RELEASE);
      in_force = mode;
      hot_level = cfg.rh_hot;
    end else if (pending) begin
      if (cfg.rh_hot < hot_level) phases.push_back(RH_PHASE_TIGHTEN);
      hot_level = min2(hot_level, cfg.rh_hot);
      if (bucket_end && gap > 1) begin
        phases.push_back(RH_PHASE_HALVE);
        gap = max2(1, gap >> 1);
      end
    end else begin
      if (cfg.rh_hot < hot_level || cfg.rh_gap > gap) phases.push_back(RH_PHASE_TIGHTEN);
      hot_level = min2(hot_level, cfg.rh_hot);
      if (cfg.rh_gap >= gap) gap = cfg.rh_gap;
      else if (bucket_end) begin
        phases.push_back(RH_PHASE_SHORTEN);
        gap = max2(cfg.rh_gap, gap >> 1);
      end
    end

    foreach (permit[s, r]) begin
      permit[s][r] = !in_force || token[s][r] > 0;
      at_floor[s][r] = in_force && token[s][r] == -burst;
    end
  endfunction

  // SETTINGS BY DECISION CYCLE
  // M, G and RH_BURST in force in each decision cycle, kept where they change
  function void note(longint d, int burst);
    if (set_cycle.size() > 0 && set_force[$] == in_force && set_gap[$] == gap && set_burst[$] == burst) return;
    set_cycle.push_back(d);
    set_force.push_back(in_force);
    set_gap.push_back(gap);
    set_burst.push_back(burst);
  endfunction

  // A pass on the PHY to a bank hot in decision cycle d, neither minimum share nor forced
  function void plain_pass(int s, int r, longint d);
    pass_cycle[s][r].push_back(d);
  endfunction

  function void clear_passes();
    foreach (pass_cycle[s, r]) pass_cycle[s][r].delete();
  endfunction

  // BOUND ON HOT PASSES
  // Every interval of decision cycles first..last in which M is 1 throughout holds at most
  // RH_BURST + ceil((t - 1) / G) plain hot passes of rank r, G the smallest gap in the interval and
  // RH_BURST the largest value in it or in the cycle before. Only intervals from one pass to
  // another need checking, since a longer one around the same passes has a bound at least as
  // large. Returns the largest excess (0 or less is within the bound) with its interval and the
  // count there.
  function int worst_interval(int s, int r, longint first, longint last, output longint from,
                              output longint to, output int count, output longint intervals);
    longint p[$];
    int worst = -(1 << 30);
    from = first;
    to = first - 1;
    count = 0;
    intervals = 0;
    foreach (pass_cycle[s][r][i]) if (pass_cycle[s][r][i] >= first && pass_cycle[s][r][i] <= last) p.push_back(pass_cycle[s][r][i]);
    for (int i = 0; i < p.size(); i++) begin
      int k = 0, g, b;
      while (k + 1 < set_cycle.size() && set_cycle[k+1] <= p[i]) k++;
      if (set_cycle.size() == 0 || set_cycle[k] > p[i] || !set_force[k]) continue;
      g = set_gap[k];
      b = set_burst[k];
      // a smaller RH_BURST clamps the bucket one cycle late, so the cycle before counts too
      if (set_cycle[k] == p[i] && k > 0) b = max2(b, set_burst[k-1]);
      k++;
      for (int j = i; j < p.size(); j++) begin
        int n = j - i + 1, bound;
        longint t = p[j] - p[i] + 1;
        bit broken = 1'b0;
        while (k < set_cycle.size() && set_cycle[k] <= p[j]) begin
          if (!set_force[k]) broken = 1'b1;
          g = min2(g, set_gap[k]);
          b = max2(b, set_burst[k]);
          k++;
        end
        if (broken) break;
        bound = b + int'((t - 1 + g - 1) / g);
        intervals++;
        if (n - bound > worst) begin
          worst = n - bound;
          from = p[i];
          to = p[j];
          count = n;
        end
      end
    end
    return worst;
  endfunction
endclass
