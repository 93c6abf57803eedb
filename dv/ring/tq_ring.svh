// ONE RING OF TWELVE UNITS
// With use_dut the units are the tq_pool instances of the testbench, each compared with its model
// in every cycle, and the hops carry what the units send. Without it the models are the units,
// which runs a plan variant on the same stimulus.
class tq_ring;
  string  name;
  int     seed;
  bit     use_dut;
  plan_e  plan;
  int     cycle;
  int     size;  // units on the ring, the others stand alone

  tq_pool_ref   model[NUM_UNITS];
  tq_ring_hop   hop  [NUM_UNITS];
  tq_chan_power power[NUM_UNITS];
  tq_ring_sb    sb;

  // INPUTS
  pool_cfg_t cfg        [NUM_UNITS];  // in force in the current cycle
  pool_cfg_t cfg_want   [NUM_UNITS];  // written, waiting to be committed
  int        cfg_at     [NUM_UNITS];  // first cycle the written values can be in force
  bit        cfg_pending[NUM_UNITS];
  bit        force_next [NUM_UNITS];  // no move off a visit
  bit        commit     [NUM_UNITS];
  int        reset_left [NUM_UNITS];
  bit        was_reset  [NUM_UNITS];
  bit        started    [NUM_UNITS];
  unit_in_t  in         [NUM_UNITS];
  bit [31:0] in_expected[NUM_UNITS];
  bit        in_wire    [NUM_UNITS];  // the input came over a hop without stages
  unit_out_t pred       [NUM_UNITS];
  unit_out_t seen       [NUM_UNITS];
  int        resets     [NUM_UNITS];
  int        postponed;

  // CONSERVATION SUM
  int     sum_e;
  int     sum_f;
  int     sum_base;
  int     allowance;
  int     case_allowance;  // an excess a case file accepts
  int     tokens;
  int     over_cycles;
  int     first_over;
  int     first_over_sum;
  int     first_over_base;
  int     max_over;
  int     max_tokens;

  // RESET OF A SHORT INSTANCE
  int     short_excess [NUM_UNITS];
  int     short_until  [NUM_UNITS];
  int     short_resets;
  int     excess_seen;

  // FLITS OF ANOTHER TYPE
  int     unknown_origin[int];
  int     unknown_next;
  int     unknown_sent;
  int     unknown_absorbed;

  // DUT
  virtual tq_ring_if     ring_v[NUM_UNITS];
  virtual tq_cfg_if      cfg_v [NUM_UNITS];
  virtual tq_pool_if     pool_v[NUM_UNITS];
  virtual tq_ring_ctl_if ctl;

  function new(string name, int seed, bit use_dut, plan_e plan, pool_cfg_t cfg0[NUM_UNITS],
               int latency[NUM_UNITS], int worst, int demand[NUM_UNITS], int period[NUM_UNITS],
               int size = NUM_UNITS);
    this.name = name;
    this.size = size;
    this.seed = seed;
    this.use_dut = use_dut;
    this.plan = plan;
    cycle = 0;
    sb = new(name, seed);
    for (int i = 0; i < NUM_UNITS; i++) begin
      model[i] = new(i, plan);
      hop[i] = new(i, latency[i], worst);
      cfg[i] = sanitize(cfg0[i]);
      power[i] = new(i, period[i], demand[i], min2(cfg[i].floor, cfg[i].pwr_limit));
      cfg_want[i] = cfg[i];
      cfg_at[i] = 0;
      cfg_pending[i] = 0;
      force_next[i] = 0;
      commit[i] = 0;
      reset_left[i] = 0;
      was_reset[i] = 0;
      started[i] = 0;
      resets[i] = 0;
      short_excess[i] = 0;
      short_until[i] = -1;
      in_wire[i] = 0;
      model[i].preset(cfg[i]);
    end
    postponed = 0;
    over_cycles = 0;
    first_over = -1;
    first_over_sum = 0;
    first_over_base = 0;
    max_over = 0;
    max_tokens = 0;
    case_allowance = 0;
    short_resets = 0;
    excess_seen = 0;
    unknown_next = 0;
    unknown_sent = 0;
    unknown_absorbed = 0;
  endfunction

  // The active registers as the sanitizer leaves them
  static function pool_cfg_t sanitize(pool_cfg_t c);
    if (c.step == 0) c.step = 1;
    if (c.max_borrow == 0) c.max_borrow = 1;
    if (c.floor > c.pwr_limit) c.floor = c.pwr_limit;
    if (c.round < 8) c.round = 8;
    if (c.lease < c.round) c.lease = c.round;
    return c;
  endfunction

  // TEST CONTROLS, effective from the next cycles
  function void write_cfg(int unit, pool_cfg_t c);
    cfg_want[unit] = sanitize(c);
    cfg_pending[unit] = 1;
    cfg_at[unit] = cycle + 2;
  endfunction

  // The active registers change in the next cycle, as a case file gives them
  function void force_cfg(int unit, pool_cfg_t c);
    cfg_want[unit] = sanitize(c);
    cfg_pending[unit] = 1;
    cfg_at[unit] = cycle + 1;
    force_next[unit] = 1;
  endfunction

  function pool_cfg_t cfg_of(int unit);
    return cfg_pending[unit] ? cfg_want[unit] : cfg[unit];
  endfunction

  function void write_base(int unit, int mw);
    pool_cfg_t c = cfg_of(unit);
    c.pwr_limit = mw;
    write_cfg(unit, c);
  endfunction

  function void write_enable(int unit, bit enable);
    pool_cfg_t c = cfg_of(unit);
    c.enable = enable;
    write_cfg(unit, c);
  endfunction

  function void write_master(int unit, bit master);
    pool_cfg_t c = cfg_of(unit);
    c.master = master;
    write_cfg(unit, c);
  endfunction

  function void reset_unit(int unit, int cycles);
    reset_left[unit] = max2(reset_left[unit], cycles);
  endfunction

  function void lose_token(int h, int from, int count = 1);
    hop[h].drop_from = from;
    hop[h].drop_count = count;
  endfunction

  function void delay_flit(int h, int cycles);
    hop[h].delay_count = 1;
    hop[h].delay_cycles = cycles;
  endfunction

  function bit inject_unknown(int h);
    bit [1:0] kind;
    int        id = unknown_next % 16384;
    bit [31:0] data;
    do kind = 2'($urandom); while (kind == FLIT_TOKEN);
    data = {kind, 14'(id), 16'($urandom)};
    if (!hop[h].inject(cycle, data)) return 0;
    unknown_origin[id] = h;
    unknown_next++;
    unknown_sent++;
    return 1;
  endfunction

  function void set_demand(int unit, int mw);
    power[unit].demand = mw;
  endfunction

  function void set_plan(plan_e plan);
    this.plan = plan;
    foreach (model[i]) model[i].plan = plan;
  endfunction

  // QUERIES
  function int e_of(int unit);
    return model[unit].effective(cfg[unit]);
  endfunction

  function int active_master();
    for (int i = 0; i < NUM_UNITS; i++) if (cfg[i].enable && cfg[i].master) return i;
    return -1;
  endfunction

  function int total_lent();
    int sum = 0;
    foreach (model[i]) sum += model[i].lent;
    return sum;
  endfunction

  function int total_borrowed();
    int sum = 0;
    foreach (model[i]) sum += model[i].borrowed;
    return sum;
  endfunction

  function bit all_at_base();
    for (int i = 0; i < size; i++) if (model[i].rejoin || e_of(i) != cfg[i].pwr_limit) return 0;
    return 1;
  endfunction

  // Cycle 0, with every unit in reset
  function void start(int reset_cycles);
    for (int i = 0; i < NUM_UNITS; i++) reset_left[i] = reset_cycles;
    cycle = -1;
    advance();
  endfunction

  // EVALUATION OF THE CURRENT CYCLE
  function void eval();
    if (use_dut) for (int i = 0; i < NUM_UNITS; i++) sample(i);

    // Hops without stages deliver the registered output of the unit upstream in the same cycle
    for (int i = 0; i < size; i++) begin
      int down = (i + 1) % size;
      bit valid = use_dut ? seen[i].valid : (in[i].rst_n && model[i].pipe_valid[2]);
      bit [31:0] data = use_dut ? seen[i].data : model[i].pipe_data[2];
      in_wire[down] = 0;
      if (hop[i].latency != 0 || !valid) continue;
      if (in[down].valid) $fatal(1, "%s: two flits for unit %0d in cycle %0d", name, down, cycle);
      if (hop[i].drop_count > 0) $fatal(1, "%s: a token cannot be lost on a hop without stages", name);
      in[down].valid = 1;
      in[down].data = data;
      in_expected[down] = model[i].pipe_valid[2] ? model[i].pipe_data[2] : '0;
      in_wire[down] = 1;
    end

    sum_e = 0;
    sum_f = 0;
    sum_base = 0;
    tokens = 0;
    allowance = 0;
    for (int i = 0; i < size; i++) begin
      sum_e += model[i].effective(in[i].cfg);
      sum_base += in[i].cfg.pwr_limit;
      sum_f += model[i].free_inside() + hop[i].free_in_flight();
      tokens += model[i].tokens_inside() + hop[i].tokens_in_flight();
      if (in[i].valid && !in_wire[i] && is_token(in_expected[i])) begin
        sum_f += flit_free(in_expected[i]);
        tokens++;
      end
      if (short_excess[i] > 0) allowance += short_excess[i];
    end
    allowance += case_allowance;
    if (tokens > max_tokens) begin
      max_tokens = tokens;
    end
    if (sum_e + sum_f > sum_base) begin
      int over = sum_e + sum_f - sum_base;
      if (over > excess_seen) excess_seen = over;
      if (over > allowance) begin
        if (tq_pool_ref::trace)
          $display("TRACE %0d %s sum over: E %0d F %0d base %0d", cycle, name, sum_e, sum_f, sum_base);
        over_cycles++;
        if (first_over < 0) begin
          first_over = cycle;
          first_over_sum = sum_e + sum_f;
          first_over_base = sum_base;
        end
        if (over > max_over) max_over = over;
      end
    end
    if (use_dut) begin
      ctl.sum_e = sum_e;
      ctl.sum_f = sum_f;
      ctl.sum_base = sum_base;
      ctl.allowance = allowance;
    end

    for (int i = 0; i < NUM_UNITS; i++) begin
      bit [31:0] data;
      bit valid;
      int drops_before = model[i].rejoin_drops;
      bit rejoin_before = model[i].rejoin;
      bit short_before = model[i].is_short(in[i].cfg);
      int shortfall = in[i].cfg.floor - model[i].effective(in[i].cfg);
      if (!in[i].rst_n && !was_reset[i]) begin
        if (tq_pool_ref::trace)
          $display("TRACE %0d unit %0d reset (E %0d, B %0d, Lt %0d, C %0d, visit %0d)", cycle, i,
                   model[i].effective(in[i].cfg), model[i].borrowed, model[i].lent, model[i].claim,
                   model[i].in_visit());
        resets[i]++;
        if (started[i] && short_before) begin
          short_resets++;
          short_excess[i] = shortfall;
          short_until[i] = -1;
            end
      end
      model[i].step(cycle, in[i], pred[i]);
      if (use_dut) begin
        if (started[i]) sb.compare(cycle, i, pred[i], seen[i], was_reset[i]);
        valid = seen[i].valid;
        data = seen[i].data;
      end else begin
        seen[i] = pred[i];
        valid = pred[i].valid;
        data = pred[i].data;
      end

      // The stated excess lasts until the borrowers' leases end after the first drop
      if (short_excess[i] > 0 && short_until[i] < 0 &&
          (model[i].rejoin_drops != drops_before || (rejoin_before && !model[i].rejoin)))
        short_until[i] = cycle + in[i].cfg.lease + in[i].cfg.round;
      if (short_excess[i] > 0 && short_until[i] >= 0 && cycle >= short_until[i]) short_excess[i] = 0;

      if (valid && !is_token(data) && unknown_origin.exists(int'(data[29:16])) &&
          unknown_origin[int'(data[29:16])] == i) begin
        unknown_origin.delete(int'(data[29:16]));
        unknown_absorbed++;
      end else if (valid && i < size && hop[i].latency != 0) begin
        hop[i].send(cycle, data, pred[i].valid ? pred[i].data : '0);
      end
      power[i].tick(seen[i].limit);
    end
  endfunction

  function void sample(int i);
    seen[i].valid    = ring_v[i].out_valid;
    seen[i].data     = ring_v[i].out_data;
    seen[i].limit    = int'(pool_v[i].limit);
    seen[i].in_use   = pool_v[i].in_use;
    seen[i].rejoin   = pool_v[i].state.rejoin;
    seen[i].borrowed = int'(pool_v[i].state.borrowed);
    seen[i].lent     = int'(pool_v[i].state.lent);
    seen[i].claim    = int'(pool_v[i].state.claim);
    seen[i].e        = int'(pool_v[i].state.limit);
    seen[i].epoch    = int'(pool_v[i].state.epoch);
    seen[i].drain    = pool_v[i].state.drain;
    seen[i].ev       = pool_v[i].events;
    seen[i].loop_rejoin = pool_v[i].rejoin;
  endfunction

  // INPUTS OF THE NEXT CYCLE
  function void advance();
    cycle++;
    for (int i = 0; i < NUM_UNITS; i++) begin
      int        up = (i < size) ? (i + size - 1) % size : i;
      bit [31:0] data;
      bit [31:0] expected;
      was_reset[i] = (cycle > 0) && !in[i].rst_n;
      if (cycle > 0 && in[i].rst_n) started[i] = 1;
      commit[i] = 0;
      if (cfg_pending[i] && cycle + 1 == cfg_at[i]) commit[i] = 1;
      if (cfg_pending[i] && cycle >= cfg_at[i]) begin
        // An enable or master change lands outside the two cycles of a visit
        bit control = cfg_want[i].enable != cfg[i].enable || cfg_want[i].master != cfg[i].master;
        if (control && model[i].in_visit() && !force_next[i]) begin
          postponed++;
          commit[i] = 1;
        end else begin
          cfg[i] = cfg_want[i];
          cfg_pending[i] = 0;
          force_next[i] = 0;
        end
      end
      in[i].cfg = cfg[i];
      in[i].rst_n = (reset_left[i] == 0);
      if (reset_left[i] > 0) reset_left[i]--;
      in[i].valid = (i < size) ? hop[up].arrive(cycle, data, expected) : 1'b0;
      in[i].data = data;
      in_expected[i] = expected;
      in[i].meas = power[i].meas;
      in[i].meas_valid = power[i].meas_valid;
      in[i].bound = power[i].bound;
    end
  endfunction

  function void drive();
    for (int i = 0; i < NUM_UNITS; i++) begin
      cfg_t c = '0;
      c.pwr_limit       = MW_W'(in[i].cfg.pwr_limit);
      c.pool_enable     = in[i].cfg.enable;
      c.pool_master     = in[i].cfg.master;
      c.pool_step       = POOL_W'(in[i].cfg.step);
      c.pool_margin     = MW_W'(in[i].cfg.margin);
      c.pool_floor      = MW_W'(in[i].cfg.floor);
      c.pool_max_borrow = POOL_W'(in[i].cfg.max_borrow);
      c.pool_lease      = LEASE_W'(in[i].cfg.lease);
      c.pool_round      = ROUND_W'(in[i].cfg.round);
      cfg_v[i].cfg        = c;
      cfg_v[i].commit     = commit[i];
      cfg_v[i].bucket_end = 1'b0;
      cfg_v[i].window_end = 1'b0;
      cfg_v[i].period_end = 1'b0;
      cfg_v[i].bucket     = '0;
      ctl.in_valid[i]     = in[i].valid;
      ctl.in_data[i]      = in[i].data;
      ctl.upstream[i]     = (i < size) ? (i + size - 1) % size : i;
      ctl.bypass[i]       = (i < size) && hop[ctl.upstream[i]].latency == 0;
      pool_v[i].meas_mw    = MW_W'(in[i].meas);
      pool_v[i].meas_valid = in[i].meas_valid;
      pool_v[i].bound      = in[i].bound;
      ctl.rst_n[i]         = in[i].rst_n;
    end
  endfunction

  function void report_sum();
    if (over_cycles == 0)
      $display("%s: sum held in every cycle (largest number of tokens in flight %0d)", name,
               max_tokens);
    else
      $display("%s: sum over in %0d cycles, first in cycle %0d (%0d mW against %0d mW), by %0d mW at most",
               name, over_cycles, first_over, first_over_sum, first_over_base, max_over);
  endfunction
endclass
