// CYCLE-EXACT COMPARISON OF EVERY UNIT WITH ITS MODEL
class tq_ring_sb;
  int     seed;
  string  test;
  int     max_report;
  int     compared;
  int     skipped;  // unit-cycles with state and events not compared
  int     mismatches;
  int     first_cycle;
  int     first_unit;
  string  first_text;

  function new(string test, int seed);
    this.test = test;
    this.seed = seed;
    max_report = 20;
    compared = 0;
    skipped = 0;
    mismatches = 0;
    first_cycle = -1;
    first_unit = -1;
    first_text = "";
  endfunction

  function string events_str(pool_event_t ev);
    string s = "";
    if (ev.token) s = {s, " token"};
    if (ev.dropped) s = {s, " dropped"};
    if (ev.unknown) s = {s, " unknown"};
    if (ev.lend) s = {s, " lend"};
    if (ev.borrow) s = {s, " borrow"};
    if (ev.recall) s = {s, " recall"};
    if (ev.expiry) s = {s, $sformatf(" expiry(B=%0d)", ev.expiry_borrowed)};
    if (ev.issue) s = {s, $sformatf(" issue(e%0d)", ev.issue_epoch)};
    return (s == "") ? " none" : s;
  endfunction

  // The values of expiry and issue mean something only with their pulse
  function pool_event_t meaningful(pool_event_t ev);
    if (!ev.expiry) ev.expiry_borrowed = '0;
    if (!ev.issue) ev.issue_epoch = '0;
    return ev;
  endfunction

  function string field(string name, int expected, int seen);
    return $sformatf(" %s expected %0d seen %0d;", name, expected, seen);
  endfunction

  // The boundary registers of state and events show a cycle in reset in the cycle after it, with
  // values the specification leaves open, so after_reset skips them
  function void compare(int cycle, int unit, unit_out_t exp, unit_out_t got, bit after_reset);
    string diff = "";
    compared++;
    if (exp.valid != got.valid || (exp.valid && exp.data != got.data))
      diff = {diff, $sformatf(" flit expected %s seen %s;", flit_str(exp.valid, exp.data),
                              flit_str(got.valid, got.data))};
    if (exp.limit != got.limit) diff = {diff, field("limit", exp.limit, got.limit)};
    if (exp.loop_rejoin != got.loop_rejoin)
      diff = {diff, field("pool_if.rejoin", int'(exp.loop_rejoin), int'(got.loop_rejoin))};
    if (exp.in_use != got.in_use) diff = {diff, field("in_use", int'(exp.in_use), int'(got.in_use))};
    if (after_reset) begin
      skipped++;
    end else begin
      diff = {diff, state_diff(exp, got)};
      if (meaningful(exp.ev) != meaningful(got.ev))
        diff = {diff, $sformatf(" events expected%s seen%s;", events_str(exp.ev), events_str(got.ev))};
    end
    if (diff == "") return;
    mismatches++;
    if (first_cycle < 0) begin
      first_cycle = cycle;
      first_unit = unit;
      first_text = diff;
    end
    if (mismatches <= max_report)
      $display("MISMATCH %s seed=%0d cycle=%0d unit=%0d:%s", test, seed, cycle, unit, diff);
  endfunction

  function string state_diff(unit_out_t exp, unit_out_t got);
    string diff = "";
    if (exp.e != got.e) diff = {diff, field("E", exp.e, got.e)};
    if (exp.borrowed != got.borrowed) diff = {diff, field("B", exp.borrowed, got.borrowed)};
    if (exp.lent != got.lent) diff = {diff, field("Lt", exp.lent, got.lent)};
    if (exp.claim != got.claim) diff = {diff, field("C", exp.claim, got.claim)};
    if (exp.epoch != got.epoch) diff = {diff, field("epoch", exp.epoch, got.epoch)};
    if (exp.rejoin != got.rejoin) diff = {diff, field("rejoin", int'(exp.rejoin), int'(got.rejoin))};
    if (exp.drain != got.drain) diff = {diff, field("drain", int'(exp.drain), int'(got.drain))};
    return diff;
  endfunction
endclass
