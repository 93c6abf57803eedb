// REFERENCE MODEL OF ONE POOL INSTANCE
// One call of step() is one clock cycle. It gives the outputs of the cycle from the state and the
// inputs of the cycle, then moves the state on to the next cycle.
class tq_pool_ref;
  static bit trace = 0;
  bit traced;

  int    id;
  plan_e plan;

  // STATE
  bit rejoin;
  int borrowed;
  int lent;
  int claim;
  int epoch;
  int idle;
  bit lease_seen;     // Q reached the lease since it was cleared
  bit restore_seen;   // Q reached the restore time since it was cleared
  bit issued;         // issued a token since reset or since it became the active master
  bit first_dropped;  // dropped the first token after reset
  bit last_active;
  bit last_enable;
  int limit_q;        // the loop's outputs follow the state one cycle later
  bit in_use_q;
  bit loop_rejoin_q;

  // INPUT REGISTER, the flit that arrived in the previous cycle and is decided on in this one
  bit        reg_valid;
  bit [31:0] reg_data;

  // PIPELINE, stage 0 holds the flit decided on in the previous cycle
  bit        pipe_valid[3];
  bit [31:0] pipe_data [3];
  bit        pipe_visit[3];

  // VISIT, read in the cycle after the decision and written at the end of the next
  int        next_borrowed;
  int        next_lent;
  int        next_claim;
  bit [31:0] next_flit;
  visit_e    next_case;
  bit        next_lend;
  bit        next_borrow;
  bit        next_recall;

  // REGISTERED STATE AND EVENTS
  unit_out_t   state_q;
  pool_event_t events_q;

  // HISTORY
  int visits[V_COUNT];
  int moves[V_COUNT];
  int takes, issues, expiries, restores, drops, rejoin_drops;
  int lease_ends;     // lease reached, with or without a loan
  int takebacks;      // Keep visits that took back from a full token
  int last_takeback;
  int own_past_h;     // lends of own budget that left F above H
  int range_errors;
  int claim_level;    // Keep visits with a claim and both F and R above H
  int flips;          // a lend after a borrow at the previous visit, or the reverse
  int last_move;      // 1 lend, -1 borrow, 0 none at the last visit
  int last_take, last_issue, last_expiry, last_restore, last_reset_end, last_rejoin_exit;

  function new(int id, plan_e plan = PLAN_SPEC);
    this.id   = id;
    this.plan = plan;
    traced = 1;
    clear_state();
    last_active = 1'b0;
    last_enable = 1'b0;
    limit_q = 0;
    in_use_q = 1'b0;
    loop_rejoin_q = 1'b0;
    foreach (visits[i]) begin
      visits[i] = 0;
      moves[i]  = 0;
    end
    takes = 0;
    issues = 0;
    expiries = 0;
    lease_ends = 0;
    takebacks = 0;
    last_takeback = 0;
    own_past_h = 0;
    range_errors = 0;
    claim_level = 0;
    flips = 0;
    last_move = 0;
    state_q = '{default: 0};
    events_q = '0;
    restores = 0;
    drops = 0;
    rejoin_drops = 0;
    last_take = -1;
    last_issue = -1;
    last_expiry = -1;
    last_restore = -1;
    last_reset_end = -1;
    last_rejoin_exit = -1;
  endfunction

  function void clear_state();
    rejoin = 1'b1;
    borrowed = 0;
    lent = 0;
    claim = 0;
    epoch = 0;
    idle = 0;
    lease_seen = 1'b0;
    restore_seen = 1'b0;
    issued = 1'b0;
    first_dropped = 1'b0;
    reg_valid = 1'b0;
    reg_data = '0;
    foreach (pipe_valid[i]) begin
      pipe_valid[i] = 1'b0;
      pipe_data[i]  = '0;
      pipe_visit[i] = 1'b0;
    end
  endfunction

  // The configuration is taken as it was before the first reset, which holds it
  function void preset(pool_cfg_t cfg);
    last_active = cfg.enable && cfg.master;
    last_enable = cfg.enable;
    limit_q = clip_limit(effective(cfg));
    in_use_q = 1'b1;
    loop_rejoin_q = 1'b1;
  endfunction

  function int effective(pool_cfg_t cfg);
    if (rejoin) return min2(cfg.floor, cfg.pwr_limit);
    return cfg.pwr_limit + borrowed - lent;
  endfunction

  function bit is_drain(pool_cfg_t cfg);
    return !cfg.enable && !rejoin && (borrowed > 0 || lent > 0);
  endfunction

  function int restore_time(pool_cfg_t cfg);
    return (plan == PLAN_LEASE) ? cfg.lease : cfg.lease + cfg.round;
  endfunction

  function int issue_time(pool_cfg_t cfg);
    return (plan == PLAN_LEASE) ? cfg.lease + cfg.round : cfg.lease + 2 * cfg.round;
  endfunction

  // Free budget of the tokens inside the unit in the current cycle
  function int free_inside();
    int sum = (reg_valid && is_token(reg_data)) ? flit_free(reg_data) : 0;
    foreach (pipe_valid[i]) if (pipe_valid[i] && is_token(pipe_data[i])) sum += flit_free(pipe_data[i]);
    return sum;
  endfunction

  function int tokens_inside();
    int n = int'(reg_valid && is_token(reg_data));
    foreach (pipe_valid[i]) if (pipe_valid[i] && is_token(pipe_data[i])) n++;
    return n;
  endfunction

  // A visit is read in this cycle or written in it
  function bit in_visit();
    return pipe_visit[0] || pipe_visit[1];
  endfunction

  function bit is_short(pool_cfg_t cfg);
    return !rejoin && effective(cfg) < cfg.floor;
  endfunction

  // VISIT READ
  function void visit(unit_in_t in, bit [31:0] flit);
    pool_cfg_t cfg = in.cfg;
    int  e = cfg.pwr_limit + borrowed - lent;
    int  free = flit_free(flit);
    int  recall = flit_recall(flit);
    int  d = cfg.step;
    int  g = cfg.floor;
    int  h = FREE_MAX - d;
    int  s = e - 2 * cfg.margin - in.meas;
    bit  wants = in.meas_valid && in.bound && (in.meas + cfg.margin >= e);
    bit  surplus = in.meas_valid && (in.meas + 2 * cfg.margin < e);
    bit  short_ = e < g;
    bit  drain = !cfg.enable && (borrowed > 0 || lent > 0);
    int  b = borrowed;
    int  l = lent;
    int  c = claim;
    int  amount = 0;
    next_case   = V_NONE;
    next_lend   = 1'b0;
    next_borrow = 1'b0;
    next_recall = 1'b0;

    if (drain && b > 0) begin
      next_case = V_DRAIN_BORROWED;
      amount = min3(d, b, FREE_MAX - free);
      b -= amount;
      free += amount;
    end else if (drain && l > 0) begin
      next_case = V_DRAIN_LENT;
      take_back(l, d, l, c, free, recall, amount);
    end else if (!cfg.enable) begin
      next_case = V_NONE;
    end else if (b > 0 && recall > free) begin
      next_case = V_PAY;
      amount = min3(d, b, recall - free);
      b -= amount;
      free += amount;
    end else if (l == 0 && surplus) begin
      next_case = V_RETURN_LEND;
      amount = min4(d, s, e - g, min2(FREE_MAX, max2(h, free + b)) - free);
      if (amount > 0) begin
        int back = min2(amount, b);
        free += amount;
        b -= back;
        l += amount - back;
        next_lend = 1'b1;
      end
    end else if (l == 0 && wants && recall <= free) begin
      next_case = V_BORROW;
      amount = min3(d, free - recall, cfg.max_borrow - b);
      if (amount > 0) begin
        b += amount;
        free -= amount;
        next_borrow = 1'b1;
      end
    end else if (l > 0 && !wants && !short_) begin
      // The claim is dropped before the take-back compares F with R
      next_case = V_KEEP;
      if (c > 0 && free > h && recall > h) claim_level++;
      recall -= min2(c, recall);
      c = 0;
      if (free > max2(h, recall)) begin
        amount = min3(d, l, free - max2(h, recall));
        l -= amount;
        free -= amount;
        takebacks++;
        last_takeback = amount;
      end else if (surplus) begin
        amount = min4(d, s, e - g, h - free);
        if (amount > 0) begin
          l += amount;
          free += amount;
          next_lend = 1'b1;
        end
      end
    end else if (l > 0 && (wants || short_)) begin
      next_case = V_RECALL;
      take_back(wants ? l : min2(l, g - e), d, l, c, free, recall, amount);
    end

    if (l > lent && free > h) own_past_h++;
    if (free < 0 || free > FREE_MAX || recall < 0 || recall > FREE_MAX) begin
      range_errors++;
      $display("MODEL ERROR unit %0d: token out of range after %s (F %0d R %0d)", id,
               visit_name(next_case), free, recall);
    end

    // Alternation of a lend and a borrow at consecutive visits
    if ((next_lend && last_move < 0) || (next_borrow && last_move > 0)) flips++;
    last_move = next_lend ? 1 : next_borrow ? -1 : 0;

    visits[next_case]++;
    if (amount > 0 || next_recall) moves[next_case]++;
    next_borrowed = b;
    next_lent     = l;
    next_claim    = c;
    next_flit     = make_token(flit_epoch(flit), free, recall);
  endfunction

  function void take_back(int target, int d, inout int l, inout int c, inout int free,
                          inout int recall, output int amount);
    int shrink;
    int grow;
    amount = min3(d, target, free);
    l -= amount;
    free -= amount;
    shrink = min2(c, amount);
    c -= shrink;
    recall -= min2(shrink, recall);
    if (plan == PLAN_NO_RECALL) return;
    grow = min2(target - amount - c, FREE_MAX - recall);
    if (grow > 0) begin
      c += grow;
      recall += grow;
      next_recall = 1'b1;
    end
  endfunction

  // ONE CYCLE
  function void step(int cycle, unit_in_t in, output unit_out_t out);
    pool_cfg_t cfg = in.cfg;
    bit active = cfg.enable && cfg.master;
    bit drain = is_drain(cfg);
    int e = effective(cfg);
    bit token = reg_valid && is_token(reg_data);
    bit become_active = active && !last_active;
    bit enable_set = cfg.enable && !last_enable;
    bit has_issued = issued && !become_active;
    bit eligible = (cfg.enable || drain) && !rejoin;
    bit take = 1'b0;
    bit forward = 1'b0;
    bit drop = 1'b0;
    bit rejoin_drop = 1'b0;
    bit leave = 1'b0;
    bit issue = 1'b0;
    bit clear_idle;
    int b = borrowed;
    int l = lent;
    int c = claim;
    int new_epoch = (epoch + 1) % 16;
    pool_event_t ev = '0;

    // OUTPUTS OF THIS CYCLE
    out.valid    = in.rst_n && pipe_valid[2];
    out.data     = pipe_data[2];
    out.limit    = limit_q;
    out.in_use   = in_use_q;
    out.loop_rejoin = loop_rejoin_q;
    out.rejoin   = state_q.rejoin;
    out.borrowed = state_q.borrowed;
    out.lent     = state_q.lent;
    out.claim    = state_q.claim;
    out.e        = state_q.e;
    out.epoch    = state_q.epoch;
    out.drain    = state_q.drain;
    out.ev       = events_q;

    // The state of this cycle leaves through the boundary registers in the next
    state_q.rejoin   = rejoin;
    state_q.borrowed = borrowed;
    state_q.lent     = lent;
    state_q.claim    = claim;
    state_q.e        = e;
    state_q.epoch    = epoch;
    state_q.drain    = drain;
    events_q = '0;

    limit_q = clip_limit(e);
    in_use_q = rejoin || cfg.enable || drain;
    loop_rejoin_q = rejoin;
    if (!in.rst_n) begin
      // The loop sees the rejoin values from the cycle after the first reset cycle
      limit_q = clip_limit(min2(cfg.floor, cfg.pwr_limit));
      in_use_q = 1'b1;
      loop_rejoin_q = 1'b1;
      clear_state();
      // The edge flops reset to 1, so a set configuration is no edge when reset ends
      last_active = 1'b1;
      last_enable = 1'b1;
      last_reset_end = cycle + 1;
      return;
    end

    // DECISION ON THE REGISTERED FLIT
    if (reg_valid && !token) begin
      ev.unknown = 1'b1;
      forward = 1'b1;
    end
    if (token) begin
      ev.token = 1'b1;
      if (active && !(has_issued && flit_epoch(reg_data) == epoch)) begin
        drop = 1'b1;
      end else if (rejoin && !active) begin
        if (!first_dropped) begin
          drop = 1'b1;
          rejoin_drop = 1'b1;
        end else begin
          leave = 1'b1;
          if (cfg.enable) take = 1'b1;
          else forward = 1'b1;
        end
      end else if (in_visit()) begin
        drop = 1'b1;
      end else if (cfg.enable || drain) begin
        take = 1'b1;
      end else begin
        forward = 1'b1;
      end
    end
    ev.dropped = drop;

    // ISSUE
    if (active && !become_active && idle >= issue_time(cfg) && !reg_valid) begin
      issue = 1'b1;
      ev.issue = 1'b1;
      ev.issue_epoch = EPOCH_W'(new_epoch);
    end

    // LEASE
    if (idle >= cfg.lease && !lease_seen && eligible) begin
      lease_ends++;
      if (borrowed != 0) begin
        ev.expiry = 1'b1;
        ev.expiry_borrowed = POOL_W'(borrowed);
      end
      b = 0;
    end
    if (idle >= restore_time(cfg) && !restore_seen && eligible) begin
      if (lent != 0) begin
        restores++;
        last_restore = cycle;
      end
      l = 0;
      c = 0;
    end
    if (rejoin && idle >= cfg.lease + 2 * cfg.round) leave = 1'b1;

    // VISIT WRITE
    if (pipe_visit[1]) begin
      b = next_borrowed;
      l = next_lent;
      c = next_claim;
      ev.lend   = next_lend;
      ev.borrow = next_borrow;
      ev.recall = next_recall;
      if (trace && traced)
        $display("TRACE %0d unit %0d %s: B %0d->%0d Lt %0d->%0d C %0d->%0d %s M %0d V %0d K %0d E %0d",
                 cycle, id, visit_name(next_case), borrowed, b, lent, l, claim, c,
                 flit_str(1, next_flit), in.meas, in.meas_valid, in.bound, e);
    end
    // A new master's lease starts again with Q, so it gives up its borrowed budget at once
    if (become_active) b = 0;
    if (plan == PLAN_DISABLE_RETURN && !cfg.enable && !rejoin) begin
      b = 0;
      l = 0;
      c = 0;
    end

    // VISIT READ
    if (pipe_visit[0]) visit(in, pipe_data[0]);

    // IDLE COUNTER
    // Enabling an instance in drain keeps its lease running from its last token
    clear_idle = take || issue || rejoin_drop || become_active ||
                 (enable_set && borrowed == 0 && lent == 0);
    lease_seen   = !clear_idle && (lease_seen || idle >= cfg.lease);
    restore_seen = !clear_idle && (restore_seen || idle >= restore_time(cfg));
    idle = clear_idle ? 0 : min2(idle + 1, (1 << IDLE_W) - 1);

    // The epoch is taken with the token, in the cycle after the decision
    if (take) epoch = flit_epoch(reg_data);
    if (issue) begin
      issued = 1'b1;
      epoch = new_epoch;
    end else if (become_active) begin
      issued = 1'b0;
    end
    if (rejoin_drop) first_dropped = 1'b1;
    if (rejoin && (leave || issue)) begin
      rejoin = 1'b0;
      last_rejoin_exit = cycle + 1;
    end

    // HISTORY
    if (take) begin
      takes++;
      last_take = cycle;
    end
    if (issue) begin
      issues++;
      last_issue = cycle;
    end
    if (trace && traced && (issue || drop || ev.expiry || (rejoin && (leave || issue))))
      $display("TRACE %0d unit %0d:%s%s%s%s", cycle, id, issue ? " issue" : "", drop ? " drop" : "",
               ev.expiry ? " expiry" : "", (rejoin && (leave || issue)) ? " leaves rejoin" : "");
    if (ev.expiry) begin
      expiries++;
      last_expiry = cycle;
    end
    if (drop) drops++;
    if (rejoin_drop) rejoin_drops++;

    // PIPELINE
    pipe_valid[2] = pipe_valid[1];
    pipe_data[2]  = pipe_visit[1] ? next_flit : pipe_data[1];
    pipe_visit[2] = pipe_visit[1];
    pipe_valid[1] = pipe_valid[0];
    pipe_data[1]  = pipe_data[0];
    pipe_visit[1] = pipe_visit[0];
    pipe_valid[0] = take || forward || issue;
    pipe_data[0]  = issue ? make_token(new_epoch, 0, 0) : reg_data;
    pipe_visit[0] = take || issue;
    reg_valid = in.valid;
    reg_data  = in.data;

    borrowed = b;
    lent = l;
    claim = c;
    last_active = active;
    last_enable = cfg.enable;
    events_q = ev;
  endfunction
endclass
