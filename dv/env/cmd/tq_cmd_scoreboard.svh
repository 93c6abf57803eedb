// CYCLE-EXACT COMPARISON OF RESPONSES AND PHY LANES
class tq_cmd_scoreboard;
  longint compared, mismatches, zero_first_reset;
  longint delayed;          // commands a gate with no throttles would have passed, no limit binding
  longint throttled;        // the same where the model has a limit binding in that offer
  longint ca1_changed;      // one-cycle commands whose second word was not carried through
  longint tenant_late[NUM_TENANTS];  // commands a gate with no throttles would have passed, by tenant
  int max_report = 20;

  function string lanes(tq_outputs o, int s);
    string t = "";
    for (int i = 0; i < NUM_PASS; i++) begin
      if (o.valid[s][i]) t = {t, $sformatf(" L%0d[cs%0d slot%0d %h/%h]", i, o.cs[s][i], o.slot[s][i],
                                           o.ca0[s][i], o.ca1[s][i])};
      else t = {t, $sformatf(" L%0d[-]", i)};
    end
    return t;
  endfunction

  function bit same(tq_outputs exp, tq_outputs got, int s);
    if (exp.accept[s] !== got.accept[s] || exp.valid[s] !== got.valid[s]) return 0;
    for (int i = 0; i < NUM_PASS; i++) begin
      if (!exp.valid[s][i]) continue;
      if (exp.ca0[s][i] !== got.ca0[s][i] || exp.cs[s][i] !== got.cs[s][i] ||
          exp.slot[s][i] !== got.slot[s][i])
        return 0;
      if (tq_two_cycle(exp.ca0[s][i]) && exp.ca1[s][i] !== got.ca1[s][i]) return 0;
    end
    return 1;
  endfunction

  // In the first cycle of a reset the registered outputs may already read zero
  function void compare(longint cycle, tq_pred p, tq_outputs got, bit first_reset_cycle);
    tq_outputs zero = new();
    bit ok = 1'b1;
    zero.clear();
    compared++;
    for (int s = 0; s < NUM_SUBCH; s++) ok &= same(p.out, got, s);
    if (!ok && first_reset_cycle) begin
      bit z = 1'b1;
      for (int s = 0; s < NUM_SUBCH; s++) z &= same(zero, got, s);
      if (z) begin
        zero_first_reset++;
        return;
      end
    end
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int j = 0; j < NUM_CAND; j++)
        if (p.free_pass[s][j] && got.accept[s][j] !== 1'b1) begin
          if (p.binding[s]) throttled++;
          else delayed++;
          tenant_late[p.tenant[s][j]]++;
        end
      for (int i = 0; i < NUM_PASS; i++)
        if (p.out.valid[s][i] && got.valid[s][i] && !tq_two_cycle(p.out.ca0[s][i]) &&
            p.out.ca1[s][i] !== got.ca1[s][i])
          ca1_changed++;
      if (same(p.out, got, s)) continue;
      mismatches++;
      if (mismatches <= max_report) begin
        $display("MISMATCH cycle=%0d sub=%0d offer_cycle=%0d offer_n=%0d", cycle, s, p.offer_cycle,
                 p.offer_n);
        $display("  expected accept=%b%s", p.out.accept[s], lanes(p.out, s));
        $display("  seen     accept=%b%s", got.accept[s], lanes(got, s));
        $write("  outcomes");
        for (int j = 0; j < NUM_CAND; j++) $write(" %s", tq_out_name(p.outcome[s][j]));
        $write("\n");
      end
    end
  endfunction
endclass

// NO LOSS, NO DUPLICATION, PER-BANK ORDER
class tq_cmd_e2e;
  longint errors, accepted, on_phy;
  int max_report = 20;
  int unsigned last_seq[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  int phy_seen[int unsigned];

  function new();
    foreach (last_seq[s, r, b]) last_seq[s][r][b] = 0;
  endfunction

  function void err(longint cycle, int s, string msg);
    errors++;
    if (errors <= max_report) $display("E2E ERROR cycle=%0d sub=%0d: %s", cycle, s, msg);
  endfunction

  // o is the offer made three cycles before, null when there was none
  function void check(longint cycle, tq_offer o, tq_outputs out);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int acc[$];
      int hit[NUM_CAND];
      int prev = -1;
      foreach (hit[j]) hit[j] = 0;
      for (int j = 0; j < NUM_CAND; j++) begin
        if (out.accept[s][j] !== 1'b1) continue;
        if (o == null || !o.valid[s][j]) err(cycle, s, $sformatf("accept of candidate %0d with no candidate", j));
        else acc.push_back(j);
      end
      accepted += acc.size();

      for (int i = 0; i < NUM_PASS; i++) begin
        int found = -1;
        if (out.valid[s][i] !== 1'b1) continue;
        on_phy++;
        if (o != null) begin
          for (int j = 0; j < NUM_CAND; j++) begin
            if (!o.valid[s][j] || o.ca0[s][j] !== out.ca0[s][i] || o.cs[s][j] !== out.cs[s][i] ||
                o.slot[s][j] !== out.slot[s][i])
              continue;
            if (tq_two_cycle(o.ca0[s][j]) && o.ca1[s][j] !== out.ca1[s][i]) continue;
            found = j;
          end
        end
        if (found < 0) begin
          err(cycle, s, $sformatf("lane %0d carries a command that was not offered", i));
          continue;
        end
        hit[found]++;
        if (out.accept[s][found] !== 1'b1) err(cycle, s, $sformatf("lane %0d carries candidate %0d, not accepted", i, found));
        if (found <= prev) err(cycle, s, "lanes out of offer order");
        prev = found;
        if (o.cmd[s][found] != null) record(cycle, s, o.cmd[s][found]);
      end

      foreach (acc[k]) begin
        if (hit[acc[k]] != 1)
          err(cycle, s, $sformatf("accepted candidate %0d appears %0d times on the lanes", acc[k], hit[acc[k]]));
      end
    end
  endfunction

  function void record(longint cycle, int s, tq_cmd c);
    if (phy_seen.exists(c.id)) err(cycle, s, $sformatf("command %0d (%s) reached the PHY twice", c.id, c.image()));
    phy_seen[c.id] = 1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!c.scope[b]) continue;
      if (c.seq <= last_seq[s][c.rank][b])
        err(cycle, s, $sformatf("%s overtook an older command of bank %0d", c.image(), b));
      last_seq[s][c.rank][b] = c.seq;
    end
  endfunction
endclass

// SCHEDULER OBLIGATIONS ON THE OFFER STREAM
// Rules 1, 2, 4, 5 and 6 of the specification, checked on the scheduler's own commands.
class tq_cmd_obligations;
  longint errors, checked;
  int max_report = 20;
  tq_cmd flight[NUM_SUBCH][$];
  tq_cmd waiting[NUM_SUBCH][$];  // left out, known to the scheduler, not yet offered again
  longint spill[NUM_SUBCH];
  bit act_passed[longint][NUM_SUBCH][NUM_RANKS][NUM_BANKS];  // activates passed, by offer cycle

  function new();
    foreach (spill[s]) spill[s] = -10;
  endfunction

  function void err(longint cycle, int s, string msg);
    errors++;
    if (errors <= max_report) $display("OBLIGATION ERROR cycle=%0d sub=%0d: %s", cycle, s, msg);
  endfunction

  static function bit refresh_class(cmd_class_e cls);
    return cls inside {CLS_REF_AB, CLS_REF_SB, CLS_RFM_AB, CLS_RFM_SB};
  endfunction

  function void offer(longint cycle, tq_offer o);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      tq_cmd xs[$];
      bit [8:0] ca = spill[s] == cycle - 1 ? 9'h1 : 9'h0;
      for (int j = 0; j < NUM_CAND; j++)
        if (o.valid[s][j] && o.cmd[s][j] != null && !o.cmd[s][j].directed) xs.push_back(o.cmd[s][j]);
      if (xs.size() == 0) continue;
      checked += xs.size();

      // rule 1: distinct banks and a free CA bus
      foreach (xs[a]) begin
        for (int b = a + 1; b < xs.size(); b++)
          if (xs[a].overlaps(xs[b])) err(cycle, s, $sformatf("%s and %s share a bank", xs[a].image(), xs[b].image()));
        if (ca[xs[a].slot] || (xs[a].two_cycle && ca[xs[a].slot+1]))
          err(cycle, s, $sformatf("%s overlaps on the CA bus", xs[a].image()));
        ca[xs[a].slot] = 1'b1;
        if (xs[a].two_cycle) ca[xs[a].slot+1] = 1'b1;
      end
      if (ca[8]) spill[s] = cycle;

      foreach (xs[i]) begin
        tq_cmd x = xs[i];
        int at = -1;
        // rule 2
        foreach (flight[s][k]) if (flight[s][k] == x) err(cycle, s, $sformatf("%s offered again in flight", x.image()));
        // rules 4 and 5: a replay waits for its scope to drain and goes in the original order
        foreach (waiting[s][k]) if (waiting[s][k] == x) at = k;
        if (at >= 0) begin
          foreach (flight[s][f])
            if (flight[s][f].overlaps(x))
              err(cycle, s, $sformatf("%s replayed with %s still in flight", x.image(), flight[s][f].image()));
        end
        foreach (waiting[s][k]) begin
          tq_cmd w = waiting[s][k];
          if (w == x || !w.overlaps(x)) continue;
          if (w.cls == CLS_ACT && refresh_class(x.cls)) continue;
          if (at >= 0 && w.seq > x.seq) continue;
          err(cycle, s, $sformatf("%s offered before the replay of %s", x.image(), w.image()));
        end
        if (at >= 0) waiting[s].delete(at);
        flight[s].push_back(x);
      end
    end
  endfunction

  // Responses to offer o, made three cycles before
  function void response(tq_offer o, logic [NUM_SUBCH-1:0][NUM_CAND-1:0] accept);
    if (o == null) return;
    rule6(o, accept);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int j = 0; j < NUM_CAND; j++) begin
        tq_cmd x = o.cmd[s][j];
        if (!o.valid[s][j] || x == null || x.directed) continue;
        foreach (flight[s][k]) begin
          if (flight[s][k] == x) begin
            flight[s].delete(k);
            break;
          end
        end
        if (!accept[s][j]) begin
          int k = 0;
          while (k < waiting[s].size() && waiting[s][k].seq < x.seq) k++;
          waiting[s].insert(k, x);
        end
      end
    end
  endfunction

  // Rule 6: no activate to a bank to which an activate passed in the offer before
  function void rule6(tq_offer o, logic [NUM_SUBCH-1:0][NUM_CAND-1:0] accept);
    bit earlier = act_passed.exists(o.cycle - 1);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int j = 0; j < NUM_CAND; j++) begin
        int r, b;
        if (!o.valid[s][j] || o.cmd[s][j] == null || o.cmd[s][j].directed || tq_decode(o.ca0[s][j]) != CLS_ACT) continue;
        r = int'(o.cs[s][j]);
        b = int'(o.ca0[s][j][CA_BA_LSB+:BA_W+BG_W]);
        if (earlier && act_passed[o.cycle - 1][s][r][b])
          err(o.cycle, s, $sformatf("%s offered after an activate to its bank passed in the offer before", o.cmd[s][j].image()));
        if (accept[s][j] === 1'b1) act_passed[o.cycle][s][r][b] = 1'b1;
      end
    end
    act_passed.delete(o.cycle - 4);
  endfunction

  // Rule 5: a left-out activate returned to the scheduler's queue is no longer owed
  function void returned(int s, tq_cmd x);
    foreach (waiting[s][k]) begin
      if (waiting[s][k] == x) begin
        waiting[s].delete(k);
        return;
      end
    end
    err(-1, s, $sformatf("%s returned to the queue without having been left out", x.image()));
  endfunction
endclass
