// REPLAY OF A CASE FILE OF THE PROTOCOL MODEL
// Case files follow doc/protocol_model.rst. Case cycle 0 is the first cycle with rst_n high, the
// events of cycle 0 are in place before the reset is released, and every other event takes effect
// in its cycle.
class tq_ring_case extends tq_ring_test;
  localparam int RESET_CYCLES = 4;

  typedef struct {
    int     cycle;
    int     unit;  // -1 for every unit
    string  action;
    string  args[$];
    int     line;
  } case_event_t;

  string       path;
  string       expectation;
  case_event_t events[$];
  int          end_cycle;
  int          next_apply;
  int          next_check;
  int          checks_done;

  function new(string path, int seed);
    super.new("ring_case", seed);
    this.path = path;
    expectation = "";
    end_cycle = -1;
    next_apply = 0;
    next_check = 0;
    checks_done = 0;
  endfunction

  function void split(string text, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      byte ch = text[i];
      if (ch == "#") break;
      if (ch == " " || ch == "\t" || ch == "\n" || ch == "\r") begin
        if (word != "") words.push_back(word);
        word = "";
      end else begin
        word = {word, $sformatf("%c", ch)};
      end
    end
    if (word != "") words.push_back(word);
  endfunction

  function void parse_error(int line, string what);
    $fatal(1, "%s:%0d: %s", path, line, what);
  endfunction

  function void load();
    int fd = $fopen(path, "r");
    int line = 0;
    size = NUM_UNITS + 1;
    if (fd == 0) $fatal(1, "case file %s cannot be read", path);
    while (!$feof(fd)) begin
      string text = "";
      string words[$];
      case_event_t ev;
      void'($fgets(text, fd));
      line++;
      if (line == 1 && text.len() > 10 && text.substr(0, 9) == "# expect: ")
        expectation = text.substr(10, text.len() - 2);
      split(text, words);
      if (words.size() == 0) continue;
      if (words[0] == "ring") begin
        size = words[1].atoi();
        if (size < 2 || size > NUM_UNITS) parse_error(line, "ring of 2 to 12 instances");
        continue;
      end
      if (words[0] == "end") begin
        end_cycle = words[1].atoi();
        continue;
      end
      if (words.size() < 3) parse_error(line, "expected <cycle> <instance> <action>");
      ev.cycle = words[0].atoi();
      if (words[1] == "*") begin
        ev.unit = -1;
      end else begin
        ev.unit = words[1].atoi();
        if (ev.unit < 0 || ev.unit >= NUM_UNITS) parse_error(line, "no such instance");
      end
      ev.action = words[2];
      for (int i = 3; i < words.size(); i++) ev.args.push_back(words[i]);
      ev.line = line;
      // The format asks for rising cycles. A line out of order is moved back, keeping file order.
      if (events.size() > 0 && ev.cycle < events[events.size() - 1].cycle) begin
        int at = events.size();
        $display("%s: NOTE %s:%0d is out of cycle order", name, path, line);
        while (at > 0 && events[at - 1].cycle > ev.cycle) at--;
        events.insert(at, ev);
      end else begin
        events.push_back(ev);
      end
    end
    $fclose(fd);
    if (size == NUM_UNITS + 1) $fatal(1, "%s has no ring line", path);
    if (end_cycle < 0) $fatal(1, "%s has no end line", path);
  endfunction

  function int arg(case_event_t ev, int i = 0);
    if (i >= ev.args.size()) parse_error(ev.line, $sformatf("%s needs an argument", ev.action));
    return ev.args[i].atoi();
  endfunction

  // Applies a configuration event to c, or returns 0 for any other action
  function bit set_field(ref pool_cfg_t c, case_event_t ev);
    case (ev.action)
      "base":       c.pwr_limit = arg(ev);
      "floor":      c.floor = arg(ev);
      "step":       c.step = arg(ev);
      "margin":     c.margin = arg(ev);
      "max_borrow": c.max_borrow = arg(ev);
      "lease":      c.lease = arg(ev);
      "round":      c.round = arg(ev);
      "master":     c.master = 1;
      "enable":     c.enable = 1;
      "disable":    c.enable = 0;
      default:      return 0;
    endcase
    return 1;
  endfunction

  function void set_demand(tq_chan_power p, case_event_t ev);
    string level = (ev.args.size() > 0) ? ev.args[0] : "";
    case (level)
      "idle":    p.force_meas(0, 0, 0);
      "surplus": p.force_meas(0, 0, 1);
      "want":    p.force_meas(65535, 1, 1);
      default:   parse_error(ev.line, {"unknown demand ", level});
    endcase
  endfunction

  function bit units_of(case_event_t ev, int u);
    return ev.unit == -1 ? u < size : ev.unit == u;
  endfunction

  virtual function void configure();
    load();
    foreach (cfg0[u]) begin
      cfg0[u].enable = 0;
      cfg0[u].master = 0;
    end
    foreach (events[i]) begin
      case_event_t ev = events[i];
      if (ev.cycle != 0) continue;
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (!units_of(ev, u)) continue;
        if (ev.action == "hop") latency[u] = arg(ev);
        else if (ev.action != "demand" && !set_field(cfg0[u], ev) && ev.action != "check" &&
                 ev.action != "allow" && ev.action != "drop_next_token")
          parse_error(ev.line, {"not an event of cycle 0: ", ev.action});
      end
    end
    worst = 0;
    foreach (latency[u]) worst = max2(worst, latency[u]);
    // Events of cycle 0 that are not set-up stay for the replay
    while (next_apply < events.size() && events[next_apply].cycle == 0 &&
           events[next_apply].action != "drop_next_token" && events[next_apply].action != "check" &&
           events[next_apply].action != "allow")
      next_apply++;
  endfunction

  function void apply(case_event_t ev, int u);
    pool_cfg_t c = ring.cfg_of(u);
    if (set_field(c, ev)) begin
      ring.force_cfg(u, c);
      return;
    end
    case (ev.action)
      "hop": ring.hop[u].latency = arg(ev);
      "demand": set_demand(ring.power[u], ev);
      "reset": ring.reset_unit(u, arg(ev));
      "drop_next_token": ring.lose_token(u, ring.cycle + 1);
      "allow": ring.case_allowance = arg(ev);
      "check": ;
      default: parse_error(ev.line, {"unknown action ", ev.action});
    endcase
  endfunction

  function bit value_of(unit_out_t o, string f, output int v);
    case (f)
      "borrowed": v = o.borrowed;
      "lent":     v = o.lent;
      "claim":    v = o.claim;
      "limit":    v = o.e;
      "rejoin":   v = int'(o.rejoin);
      "drain":    v = int'(o.drain);
      default:    return 0;
    endcase
    return 1;
  endfunction

  function void check_line(case_event_t ev, int u);
    int want = arg(ev, 1);
    int model_v;
    int dut_v;
    if (!value_of(ring.pred[u], ev.args[0], model_v)) parse_error(ev.line, {"unknown field ", ev.args[0]});
    void'(value_of(ring.seen[u], ev.args[0], dut_v));
    checks_done++;
    check(model_v == want, $sformatf("line %0d, cycle %0d: instance %0d %s: model %0d, the case expects %0d",
                                     ev.line, ev.cycle, u, ev.args[0], model_v, want));
    check(dut_v == want, $sformatf("line %0d, cycle %0d: instance %0d %s: DUT %0d, the case expects %0d",
                                   ev.line, ev.cycle, u, ev.args[0], dut_v, want));
  endfunction

  // Called after the evaluation of ring cycle k, which is case cycle k - RESET_CYCLES. Checks
  // look at that cycle, and the events of the next case cycle are put in place for it.
  virtual function void check_cycle();
    int now = ring.cycle - RESET_CYCLES;
    while (next_check < events.size() && events[next_check].cycle <= now) begin
      case_event_t ev = events[next_check];
      if (ev.action == "check" && ev.cycle == now)
        for (int u = 0; u < NUM_UNITS; u++) if (units_of(ev, u)) check_line(ev, u);
      next_check++;
    end
    while (next_apply < events.size() && events[next_apply].cycle <= now + 1) begin
      case_event_t ev = events[next_apply];
      if (ev.action != "check")
        for (int u = 0; u < NUM_UNITS; u++) if (units_of(ev, u)) apply(ev, u);
      next_apply++;
    end
  endfunction

  virtual task body();
    // The ring closes over the first units, and the others stand alone
    foreach (events[i]) if (events[i].cycle == 0 && events[i].action == "demand")
      for (int u = 0; u < NUM_UNITS; u++) if (units_of(events[i], u)) set_demand(ring.power[u], events[i]);
    $display("%s: %s, ring of %0d, %0d events to cycle %0d; expect: %s", name, path, size,
             events.size(), end_cycle, expectation);
    while (ring.cycle - RESET_CYCLES <= end_cycle) tick();
    check(next_check == events.size(), "events left after the end");
    $display("%s: %0d check lines", name, checks_done);
  endtask
endclass
