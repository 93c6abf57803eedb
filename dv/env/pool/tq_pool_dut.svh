// THE BLOCK AS THE RING SEES IT
// The testbench keeps its own account of what the block borrowed, lent and claimed, from the
// tokens that enter and leave it and from the rules of the specification. Readouts over APB are
// compared with that account, and the account enters the conservation sum.
typedef struct {
  longint from;                // first cycle of this state
  int borrowed, lent, claim, limit, epoch;
  bit rejoin, drain;
} tq_pool_snap_t;

typedef struct {
  bit [FLIT_W-1:0] data;
  tq_arrive_e what;
  bit stray;
} tq_pool_entry_t;

class tq_pool_dut extends tq_pool_inst;
  tq_pool_entry_t held[longint];  // flits that entered the block, by decision cycle
  tq_pool_snap_t hist[$];
  int errors;
  int max_report = 30;
  string tag = "POOL";

  // moves seen, for the reports
  longint n_pays, n_handbacks, n_takebacks, n_keeps, n_forwards, n_claim_drops;
  longint last_move = -1, last_borrow = -1, first_borrow = -1, full_borrow = -1;
  longint first_borrow_tokens, full_borrow_tokens;
  int most_borrowed, most_lent;
  longint tokens_seen;         // tokens that left the block tok_out a visit
  longint floor_checked;
  bit trace;                   // print every visit

  function void err(longint c, string msg);
    errors++;
    if (errors <= max_report) $display("%s ERROR cycle=%0d: %s", tag, c, msg);
  endfunction

  function void snap(longint c);
    tq_pool_snap_t s;
    s.from = c;
    s.borrowed = borrowed;
    s.lent = lent;
    s.claim = claim;
    s.limit = limit();
    s.epoch = epoch;
    s.rejoin = rejoin;
    s.drain = drain();
    if (hist.size() > 0) begin
      tq_pool_snap_t p = hist[$];
      if (p.borrowed == s.borrowed && p.lent == s.lent && p.claim == s.claim && p.limit == s.limit &&
          p.epoch == s.epoch && p.rejoin == s.rejoin && p.drain == s.drain)
        return;
      if (p.from == c) void'(hist.pop_back());
    end
    hist.push_back(s);
    if (hist.size() > 4096) hist.pop_front();
  endfunction

  // The states in force at some cycle of [from, to]
  function void states(longint from, longint to, output tq_pool_snap_t found[$]);
    found.delete();
    for (int i = hist.size() - 1; i >= 0; i--) begin
      if (hist[i].from <= to) found.push_back(hist[i]);
      if (hist[i].from <= from) break;
    end
  endfunction

  // One flit decided on in cycle t, or the issue due in t; checked three cycles later
  function void enter(longint t, bit valid, bit [FLIT_W-1:0] data, bit stray);
    tq_pool_entry_t e;
    e.stray = stray;
    if (valid) begin
      e.data = data;
      e.what = arrive(t, data);
    end else if (issue_due(t, 1'b0)) begin
      int old = epoch;
      // the state takes the new epoch with the visit, three cycles on
      e.data = tq_token(issue(t), 0, 0);
      epoch = old;
      e.what = ARRIVE_ISSUE;
    end else return;
    held[t] = e;
  endfunction

  // What left the block in cycle c, against the flit that entered in c-3. Returns 1 when a flit
  // left; a stray one is marked for removal.
  function bit leave(longint c, bit valid, bit [FLIT_W-1:0] data, output bit stray);
    bit had = held.exists(c - 3);
    tq_pool_entry_t e;
    stray = 1'b0;
    if (had) begin
      e = held[c - 3];
      held.delete(c - 3);
      stray = e.stray;
    end
    if (!had && !valid) return 1'b0;
    if (!had) begin
      err(c, $sformatf("the flit %h left with nothing in the input register in cycle %0d and no issue due (active master=%0d, Q=%0d, Lease+2xRound=%0d)",
                       data, c - 3, active_master(), q(c - 3), cfg.lease + 2 * cfg.round));
      return 1'b1;
    end
    case (e.what)
      ARRIVE_DROP: begin
        if (valid)
          err(c, $sformatf("a token decided on in cycle %0d should have been dropped (%s), but %h left",
                           c - 3, why_drop(e.data), data));
        return valid;
      end
      ARRIVE_ISSUE: begin
        if (!valid) begin
          err(c, $sformatf("no token issued in cycle %0d, with Q at Lease+2xRound=%0d and nothing in the input register",
                           c - 3, cfg.lease + 2 * cfg.round));
          return 1'b0;
        end
        if (!tq_is_token(data) || tq_flit_epoch(data) != tq_flit_epoch(e.data))
          err(c, $sformatf("the issued flit is %h, expected a token of epoch %0d", data, tq_flit_epoch(e.data)));
        visited(c, e.data, data);
        return 1'b1;
      end
      ARRIVE_FORWARD: begin
        n_forwards++;
        if (!valid) begin
          err(c, $sformatf("the flit %h decided on in cycle %0d was not forwarded three cycles later",
                           e.data, c - 3));
          return 1'b0;
        end
        if (data !== e.data)
          err(c, $sformatf("the flit %h decided on in cycle %0d left as %h; it must be forwarded unchanged",
                           e.data, c - 3, data));
        return 1'b1;
      end
      default: begin
        if (!valid) begin
          err(c, $sformatf("the token %h decided on in cycle %0d was taken for a visit but did not leave in cycle %0d",
                           e.data, c - 3, c));
          return 1'b0;
        end
        visited(c, e.data, data);
        return 1'b1;
      end
    endcase
  endfunction

  function string why_drop(bit [FLIT_W-1:0] data);
    if (active_master()) return $sformatf("active master, issued=%0d, epoch %0d against its %0d", issued,
                                         tq_flit_epoch(data), epoch);
    if (tokens_since_reset <= 1) return "first token in rejoin";
    return "it arrived during a visit";
  endfunction

  // Infer the move from the token before and after the visit, on the account's state
  function void visited(longint c, bit [FLIT_W-1:0] tok_in, bit [FLIT_W-1:0] tok_out);
    int f0 = tq_flit_free(tok_in), r0 = tq_flit_recall(tok_in);
    int f1 = tq_flit_free(tok_out), r1 = tq_flit_recall(tok_out);
    int df = f1 - f0;
    int d = cfg.step, g = cfg.floor_mw;
    int h = 8191 - d;
    int e0 = limit();
    int b0 = borrowed, l0 = lent, c0 = claim;
    bit dr = drain();
    tokens_seen++;
    if (!tq_is_token(tok_out) || tq_flit_epoch(tok_out) != tq_flit_epoch(tok_in)) begin
      err(c, $sformatf("a visit changed the token's type or epoch: %h to %h", tok_in, tok_out));
      return;
    end
    if (df > d || -df > d) err(c, $sformatf("a visit moved %0d mW, more than POOL_STEP %0d", df, d));

    if (df > 0) begin
      int r = tq_min(df, b0);
      if (dr && b0 > 0) begin
        n_handbacks++;
        if (df > b0) err(c, $sformatf("handed back %0d mW in drain with B=%0d", df, b0));
        if (r1 != r0) err(c, $sformatf("a hand-back in drain changed R from %0d to %0d", r0, r1));
      end else if (b0 > 0 && r0 > f0) begin
        n_pays++;
        if (df > b0 || df > r0 - f0) err(c, $sformatf("paid %0d mW toward a recall with B=%0d and R-F=%0d", df, b0, r0 - f0));
        if (r1 != r0) err(c, $sformatf("paying a recall changed R from %0d to %0d", r0, r1));
      end else begin
        if (dr) err(c, $sformatf("lent %0d mW in drain", df));
        if (df > b0 && f1 > h)
          err(c, $sformatf("lent %0d mW of its own budget and left F=%0d, above 8191 - POOL_STEP = %0d", df - b0, f1, h));
        ev_lend.push_back(c);
        if (l0 > 0 && e0 < g) err(c, $sformatf("lent more with E=%0d below the floor %0d", e0, g));
        if (l0 > 0) begin
          int want_r = r0 - tq_min(c0, r0);
          if (r1 != want_r) err(c, $sformatf("lending more must drop the claim %0d: R should go from %0d to %0d, went to %0d",
                                             c0, r0, want_r, r1));
          claim = 0;
        end else if (r1 != r0) err(c, $sformatf("a return or lend changed R from %0d to %0d", r0, r1));
      end
      borrowed = b0 - r;
      lent = l0 + df - r;
      if (lent > l0) begin
        floor_checked++;
        if (limit() < g)
          err(c, $sformatf("lent down to E=%0d, below the floor %0d (lent %0d, base %0d)", limit(), g, lent, cfg.base));
      end
      last_move = c;
    end else if (df < 0) begin
      int y = -df;
      int r_keep = r0 - tq_min(c0, r0);
      if (l0 > 0 && !dr && e0 >= g && f0 > tq_max(h, r_keep) && r1 == r_keep &&
          y == tq_min(tq_min(d, l0), f0 - tq_max(h, r_keep))) begin
        // Keep: the lender takes back what lies above both H and the lowered R, and drops its claim
        n_keeps++;
        lent = l0 - y;
        claim = 0;
      end else if (l0 > 0) begin
        int cut, z, r_mid;
        n_takebacks++;
        if (y > l0) err(c, $sformatf("took back %0d mW with only %0d lent", y, l0));
        lent = l0 - y;
        cut = tq_min(c0, y);
        claim = c0 - cut;
        r_mid = r0 - tq_min(cut, r0);
        z = r1 - r_mid;
        if (z < 0) begin
          err(c, $sformatf("took back %0d mW and R went from %0d to %0d, below %0d", y, r0, r1, r_mid));
          z = 0;
        end
        if (z > 0) begin
          claim += z;
          ev_recall.push_back(c);
        end
      end else begin
        if (dr) err(c, $sformatf("borrowed %0d mW in drain", y));
        if (r0 > f0) err(c, $sformatf("borrowed %0d mW while R=%0d > F=%0d", y, r0, f0));
        if (y > f0 - r0) err(c, $sformatf("borrowed %0d mW, more than F-R=%0d", y, f0 - r0));
        if (b0 + y > cfg.max_borrow)
          err(c, $sformatf("borrowed up to %0d mW, above POOL_MAX_BORROW %0d", b0 + y, cfg.max_borrow));
        if (r1 != r0) err(c, $sformatf("a borrow changed R from %0d to %0d", r0, r1));
        borrowed = b0 + y;
        ev_borrow.push_back(c);
        if (first_borrow < 0) begin
          first_borrow = c;
          first_borrow_tokens = tokens_seen;
        end
        if (full_borrow < 0 && borrowed == cfg.max_borrow) begin
          full_borrow = c;
          full_borrow_tokens = tokens_seen;
        end
        last_borrow = c;
      end
      last_move = c;
    end else if (r1 > r0) begin
      if (l0 == 0) err(c, $sformatf("R rose from %0d to %0d with nothing lent", r0, r1));
      claim = c0 + r1 - r0;
      ev_recall.push_back(c);
      last_move = c;
    end else if (r1 < r0) begin
      if (l0 > 0 && r1 == r0 - tq_min(c0, r0)) begin
        n_claim_drops++;
        claim = 0;
      end else
        err(c, $sformatf("a visit with no move lowered R from %0d to %0d (claim %0d)", r0, r1, c0));
    end

    epoch = tq_flit_epoch(tok_in);
    if (trace)
      $display("%s TRACE cycle=%0d visit F %0d to %0d, R %0d to %0d; B %0d to %0d, Lt %0d to %0d, C %0d to %0d, E %0d to %0d",
               tag, c, f0, f1, r0, r1, b0, borrowed, l0, lent, c0, claim, e0, limit());
    if (claim > lent) err(c, $sformatf("claim %0d above the lent %0d", claim, lent));
    if (borrowed > 0 && lent > 0) err(c, $sformatf("holds B=%0d and Lt=%0d together", borrowed, lent));
    if (borrowed > most_borrowed) most_borrowed = borrowed;
    if (lent > most_lent) most_lent = lent;
  endfunction
endclass
