typedef enum int {ARRIVE_TAKE, ARRIVE_DROP, ARRIVE_FORWARD, ARRIVE_ISSUE} tq_arrive_e;

// Flit fields
function automatic bit tq_is_token(bit [FLIT_W-1:0] data);
  return data[31:30] == FLIT_TOKEN;
endfunction

function automatic int tq_flit_epoch(bit [FLIT_W-1:0] data);
  return int'(data[29:26]);
endfunction

function automatic int tq_flit_free(bit [FLIT_W-1:0] data);
  return int'(data[25:13]);
endfunction

function automatic int tq_flit_recall(bit [FLIT_W-1:0] data);
  return int'(data[12:0]);
endfunction

function automatic bit [FLIT_W-1:0] tq_token(int epoch, int free, int recall);
  return {FLIT_TOKEN, 4'(epoch), 13'(free), 13'(recall)};
endfunction

function automatic int tq_min(int a, int b);
  return a < b ? a : b;
endfunction

function automatic int tq_max(int a, int b);
  return a > b ? a : b;
endfunction

// FLIT ON THE RING
class tq_pool_flit;
  bit [FLIT_W-1:0] data;
  longint arrive;              // cycle it reaches its destination's input, decided on in the next
  int dest;                    // ring position, 0 is the block
  bit stray;                   // injected by the testbench; removed after it leaves the block

  function new(bit [FLIT_W-1:0] data, longint arrive, int dest, bit stray = 0);
    this.data = data;
    this.arrive = arrive;
    this.dest = dest;
    this.stray = stray;
  endfunction
endclass

// POOL REGISTERS OF ONE INSTANCE, AS ACTIVE
class tq_pool_cfg;
  int base = 20000;            // PWR_LIMIT
  bit enable, master;
  int step = 250, margin = 500, floor_mw = 0, max_borrow = 4000;
  int lease = 1024, round = 128;

  function tq_pool_cfg copy();
    tq_pool_cfg c = new();
    c.base = base;
    c.enable = enable;
    c.master = master;
    c.step = step;
    c.margin = margin;
    c.floor_mw = floor_mw;
    c.max_borrow = max_borrow;
    c.lease = lease;
    c.round = round;
    return c;
  endfunction

  // The sanitizer's rules for the pool fields
  function void sanitize();
    if (base == 0) base = 1;
    if (step == 0) step = 1;
    if (floor_mw > base) floor_mw = base;
    if (max_borrow == 0) max_borrow = 1;
    if (round < 8) round = 8;
    if (lease < round) lease = round;
  endfunction
endclass

// STATE AND TOKEN RULES OF ONE INSTANCE
// Shared by the model's instances and by the account the testbench keeps of the block. Cycle t of
// a flit is the cycle it is decided on, one after it arrives at the instance's input. A state
// change made by a visit of a token decided on in t is applied in t+3, with the token's exit.
// Events are kept by the cycle in which their pulse reaches the statistics, one cycle after the
// pool's own event, because the pool registers them at its boundary.
class tq_pool_inst;
  tq_pool_cfg cfg;
  int borrowed, lent, claim;
  int epoch;
  bit rejoin;
  bit issued;                  // issued a token since it left reset or became the active master
  int tokens_since_reset;
  longint q_clear;             // the cycle in which Q was last 0
  bit lease_done, lent_done;
  longint visit_end = -100;    // last cycle of the visit in progress

  // events, by the cycle the statistics see them
  longint ev_token[$], ev_dropped[$], ev_unknown[$], ev_lend[$], ev_borrow[$], ev_recall[$];
  longint ev_expiry[$], ev_issue[$];
  int expiry_value[$], issue_epoch[$];

  function new();
    cfg = new();
  endfunction

  function bit active_master();
    return cfg.enable && cfg.master;
  endfunction

  function bit drain();
    return !cfg.enable && (borrowed > 0 || lent > 0);
  endfunction

  function bit in_use();
    return cfg.enable || drain();
  endfunction

  function int limit();
    if (rejoin) return tq_min(cfg.floor_mw, cfg.base);
    return cfg.base + borrowed - lent;
  endfunction

  function longint q(longint c);
    return c - q_clear;
  endfunction

  function void clear_q(longint c);
    q_clear = c + 1;
    lease_done = 1'b0;
    lent_done = 1'b0;
  endfunction

  // After reset: rejoin, nothing lent or borrowed, epoch 0, Q 0 in the first cycle after it
  function void reset(longint first);
    borrowed = 0;
    lent = 0;
    claim = 0;
    epoch = 0;
    rejoin = 1'b1;
    issued = 1'b0;
    tokens_since_reset = 0;
    q_clear = first;
    lease_done = 1'b0;
    lent_done = 1'b0;
    visit_end = -100;
  endfunction

  // A running instance of the model, already out of rejoin
  function void start(longint c);
    reset(c);
    rejoin = 1'b0;
  endfunction

  // Q runs out in cycle c: borrowed budget dropped, lent budget restored, rejoin left. Returns 1
  // when a lease expiry is raised in this cycle, which needs a loan. The change is seen from c+1.
  function bit lease_step(longint c, output int dropped);
    bit expired = 1'b0;
    dropped = 0;
    if (rejoin) begin
      if (q(c) >= cfg.lease + 2 * cfg.round) rejoin = 1'b0;
      return 1'b0;
    end
    if (!in_use()) return 1'b0;
    if (!lease_done && q(c) >= cfg.lease) begin
      lease_done = 1'b1;
      dropped = borrowed;
      borrowed = 0;
      if (dropped != 0) begin
        expired = 1'b1;
        ev_expiry.push_back(c + 1);
        expiry_value.push_back(dropped);
      end
    end
    if (!lent_done && q(c) >= cfg.lease + cfg.round) begin
      lent_done = 1'b1;
      lent = 0;
      claim = 0;
    end
    return expired;
  endfunction

  // What the instance does with a flit decided on in t, from its state in t
  function tq_arrive_e arrive(longint t, bit [FLIT_W-1:0] data);
    if (!tq_is_token(data)) begin
      ev_unknown.push_back(t + 1);
      return ARRIVE_FORWARD;
    end
    ev_token.push_back(t + 1);
    tokens_since_reset++;
    if (active_master()) begin
      if (!issued || tq_flit_epoch(data) != epoch || t <= visit_end) return dropped(t);
      return taken(t);
    end
    if (rejoin) begin
      if (tokens_since_reset == 1) begin
        clear_q(t);
        return dropped(t);
      end
      rejoin = 1'b0;
      if (!in_use()) return ARRIVE_FORWARD;
      return taken(t);
    end
    if (t <= visit_end) return dropped(t);
    if (in_use()) return taken(t);
    return ARRIVE_FORWARD;
  endfunction

  local function tq_arrive_e dropped(longint t);
    ev_dropped.push_back(t + 1);
    return ARRIVE_DROP;
  endfunction

  local function tq_arrive_e taken(longint t);
    clear_q(t);
    visit_end = t + 2;
    return ARRIVE_TAKE;
  endfunction

  // The active master issues in the first cycle with Q >= Lease + 2 x Round and no flit in its
  // input register; the token is visited as if it had been decided on then
  function bit issue_due(longint c, bit arriving);
    return active_master() && !arriving && q(c) >= cfg.lease + 2 * cfg.round && c > visit_end;
  endfunction

  function int issue(longint c);
    epoch = (epoch + 1) % 16;
    issued = 1'b1;
    rejoin = 1'b0;
    clear_q(c);
    visit_end = c + 2;
    ev_issue.push_back(c + 1);
    issue_epoch.push_back(epoch);
    return epoch;
  endfunction

  // Software makes it the active master, or sets ENABLE, in a commit active from cycle c. It
  // becomes the active master in c, so Q is 0 in c+1. A new master drops its loan without an
  // expiry, and an instance enabled again in drain keeps Q.
  function void configure(longint c, tq_pool_cfg next);
    bit was_master = active_master();
    bit was_enabled = cfg.enable;
    bit had_loan = borrowed > 0 || lent > 0;
    cfg = next.copy();
    if (active_master() && !was_master) begin
      issued = 1'b0;
      borrowed = 0;
      clear_q(c);
    end
    if (cfg.enable && !was_enabled && !had_loan) clear_q(c);
  endfunction

  static function longint count_upto(longint ev[$], longint c);
    longint n = 0;
    foreach (ev[i]) if (ev[i] <= c) n++;
    return n;
  endfunction
endclass
