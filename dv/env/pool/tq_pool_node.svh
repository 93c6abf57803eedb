// ONE OF THE OTHER INSTANCES OF THE RING
// Its channel draws what it demands up to its effective limit, and its loop measures that once
// per period: M is the lesser of the two and K says the limit held the channel down.
class tq_pool_node extends tq_pool_inst;
  int position;
  int demand;
  int period = 2048;
  longint next_meas;
  int meas;
  bit bound;
  bit meas_valid = 1'b1;

  // visit in progress: the state and the token it leaves with
  bit pending;
  longint pending_at;
  bit [FLIT_W-1:0] pending_data;
  bit [FLIT_W-1:0] pending_in;
  int next_borrowed, next_lent, next_claim;

  // time at its base since the latest loss
  longint at_base_from = -1;

  function new(int position);
    super.new();
    this.position = position;
  endfunction

  function void measure(longint c);
    int e = limit();
    meas = demand < e ? demand : e;
    bound = demand > e;
    next_meas = c + period;
  endfunction

  function void set_demand(int mw);
    demand = mw;
  endfunction

  // The visit of a token taken in t, on the state of t+1, applied in t+3, four cycles after it
  // arrived
  function void visit(longint t, bit [FLIT_W-1:0] data);
    int f = tq_flit_free(data), r = tq_flit_recall(data);
    int e = limit();
    int d = cfg.step, g = cfg.floor_mw, x = cfg.max_borrow;
    int h = 8191 - d;
    bit wants = meas_valid && bound && meas + cfg.margin >= e;
    bit surplus = meas_valid && meas + 2 * cfg.margin < e;
    int s = e - 2 * cfg.margin - meas;
    bit short_of = e < g;
    int b = borrowed, l = lent, cl = claim;
    int amount;

    if (drain() && b > 0) begin
      amount = tq_min(d, tq_min(b, 8191 - f));
      b -= amount;
      f += amount;
    end else if (drain() && l > 0) begin
      take_back(t, l, d, f, r, l, cl);
    end else if (b > 0 && r > f) begin
      amount = tq_min(d, tq_min(b, r - f));
      b -= amount;
      f += amount;
    end else if (l == 0 && surplus) begin
      amount = tq_min(tq_min(d, s), tq_min(e - g, tq_min(8191, tq_max(h, f + b)) - f));
      if (amount > 0) begin
        f += amount;
        l += amount - tq_min(amount, b);
        b -= tq_min(amount, b);
        ev_lend.push_back(t + 3);
      end
    end else if (l == 0 && wants && r <= f) begin
      amount = tq_min(d, tq_min(f - r, x - b));
      if (amount > 0) begin
        b += amount;
        f -= amount;
        ev_borrow.push_back(t + 3);
      end
    end else if (l > 0 && !wants && !short_of) begin
      // Keep: the claim goes first, then the take-back sees the lowered R
      r -= tq_min(cl, r);
      cl = 0;
      if (f > tq_max(h, r)) begin
        amount = tq_min(tq_min(d, l), f - tq_max(h, r));
        l -= amount;
        f -= amount;
      end else if (surplus) begin
        amount = tq_min(tq_min(d, s), tq_min(e - g, h - f));
        if (amount > 0) begin
          l += amount;
          f += amount;
          ev_lend.push_back(t + 3);
        end
      end
    end else if (l > 0) begin
      take_back(t, wants ? l : tq_min(l, g - e), d, f, r, l, cl);
    end

    pending = 1'b1;
    pending_at = t + 3;
    pending_in = data;
    pending_data = tq_token(tq_flit_epoch(data), f, r);
    next_borrowed = b;
    next_lent = l;
    next_claim = cl;
    epoch = tq_flit_epoch(data);
  endfunction

  // Take back and recall with target T
  local function void take_back(longint t, int target, int d, inout int f, inout int r, inout int l,
                                inout int cl);
    int y = tq_min(d, tq_min(target, f));
    int c, z;
    l -= y;
    f -= y;
    c = tq_min(cl, y);
    cl -= c;
    r -= tq_min(c, r);
    z = tq_min(target - y - cl, 8191 - r);
    if (z > 0) begin
      cl += z;
      r += z;
      ev_recall.push_back(t + 3);
    end
  endfunction

  // The visit's state in its exit cycle
  function bit finish(longint c, output bit [FLIT_W-1:0] data);
    if (!pending || pending_at != c) return 1'b0;
    pending = 1'b0;
    borrowed = next_borrowed;
    lent = next_lent;
    claim = next_claim;
    data = pending_data;
    return 1'b1;
  endfunction
endclass
