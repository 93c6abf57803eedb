// THE RING OF TWELVE: THE BLOCK AT POSITION 0 AND ELEVEN MODEL INSTANCES
// Position p sends to p+1 through hop p, whose delay is hop[p] register stages. Every step runs in
// one cycle at the falling edge: the block's output of the cycle is read, the model instances
// move their flits, the conservation sum is checked, and the block's input for the cycle is driven.
// Every instance registers a flit at its input and decides on it in the cycle after it arrives.
class tq_pool_ring;
  localparam int N = 12;
  virtual tq_ring_if vif;
  tq_pool_node node[N];        // 1 to 11
  tq_pool_dut dut;
  int hop[N];
  tq_pool_flit flits[$];        // flits on the hops
  tq_pool_flit passing[$];     // flits a model instance forwards, with their exit cycle in arrive
  bit [FLIT_W-1:0] inject[$];  // flits the testbench puts on the block's input
  bit in_valid_q;              // the block's input register
  bit [FLIT_W-1:0] in_data_q;
  bit in_stray_q;
  longint cycle = -1;
  bit started;
  bit rst_prev;
  int errors;

  // token loss
  bit cut[N];                  // every flit sent into the hop is dropped
  int drop_next = -1;          // the next token sent into this hop is dropped
  longint loss_cycle = -1;
  int lost_free;
  longint lost_flits;
  longint stray_removed;
  longint dut_at_base = -1;    // first cycle of the block at its base after the loss

  // conservation sum
  longint sum_checked;
  int worst_excess = -1 << 30;
  longint worst_excess_at;
  int sum_errors;

  function new(virtual tq_ring_if vif);
    this.vif = vif;
    dut = new();
    for (int p = 1; p < N; p++) node[p] = new(p);
    foreach (hop[p]) hop[p] = 0;
    vif.in_valid = 1'b0;
    vif.in_data = '0;
  endfunction

  function void err(longint c, string msg);
    errors++;
    if (errors <= 30) $display("RING ERROR cycle=%0d: %s", c, msg);
  endfunction

  // Twelve times the four cycles of an instance plus every hop
  function int round_trip();
    int n = 4 * N;
    foreach (hop[p]) n += hop[p];
    return n;
  endfunction

  function int base_sum();
    int n = dut.cfg.base;
    for (int p = 1; p < N; p++) n += node[p].cfg.base;
    return n;
  endfunction

  // The model instances start out of rejoin with nothing lent; the master among them issues its
  // first token at once
  function void start(longint c, int master);
    for (int p = 1; p < N; p++) begin
      node[p].start(c);
      node[p].cfg.master = p == master;
      node[p].cfg.enable = 1'b1;
      node[p].measure(c - $urandom_range(node[p].period - 1));
      if (p == master) node[p].q_clear = c - node[p].cfg.lease - 2 * node[p].cfg.round;
    end
    started = 1'b1;
  endfunction

  function void send(int p, longint c, bit [FLIT_W-1:0] data, bit stray = 0);
    tq_pool_flit f;
    if (cut[p] || (drop_next == p && tq_is_token(data))) begin
      lost_flits++;
      if (drop_next == p && tq_is_token(data)) begin
        drop_next = -1;
        loss_cycle = c;
        lost_free = tq_flit_free(data);
        $display("INFO ring: token %h dropped on hop %0d in cycle %0d", data, p, c);
      end
      return;
    end
    f = new(data, c + hop[p], (p + 1) % N, stray);
    flits.push_back(f);
  endfunction

  // The block left reset in cycle first, before the ring's first step
  function void attach(longint first);
    dut.reset(first);
    rst_prev = 1'b1;
  endfunction

  function void step(longint c, bit rst_n);
    bit valid, stray, arriving;
    bit [FLIT_W-1:0] data;
    tq_pool_flit f;
    cycle = c;

    // THE BLOCK'S OUTPUT
    if (vif.out_valid === 1'bx || (vif.out_valid === 1'b1 && $isunknown(vif.out_data)))
      err(c, "pool_valid_o or the flit on pool_data_o is unknown");
    if (!rst_n || !rst_prev) begin
      if (!rst_n && vif.out_valid === 1'b1) err(c, "pool_valid_o is 1 while rst_n is low");
      dut.held.delete();
    end else if (dut.leave(c, vif.out_valid === 1'b1, vif.out_data, stray)) begin
      if (started) send(0, c, vif.out_data, stray);
    end
    if (rst_n && !rst_prev) dut.reset(c);
    rst_prev = rst_n;
    dut.snap(c);
    if (loss_cycle >= 0 && dut_at_base < 0 && dut.limit() == dut.cfg.base) dut_at_base = c;

    if (started) begin
      // MODEL INSTANCES SEND
      for (int p = 1; p < N; p++) if (node[p].finish(c, data)) send(p, c, data);
      for (int i = passing.size() - 1; i >= 0; i--) begin
        if (passing[i].arrive == c) begin
          send(passing[i].dest, c, passing[i].data);
          passing.delete(i);
        end
      end

      check_sum(c);

      // MODEL INSTANCES RECEIVE
      for (int p = 1; p < N; p++) begin
        int dropped;
        tq_pool_node n = node[p];
        arriving = 1'b0;
        void'(n.lease_step(c, dropped));
        for (int i = 0; i < flits.size(); i++) begin
          if (flits[i].dest != p || flits[i].arrive + 1 != c) continue;
          f = flits[i];
          flits.delete(i);
          arriving = 1'b1;
          if (f.stray) begin
            stray_removed++;
            break;
          end
          case (n.arrive(c, f.data))
            ARRIVE_TAKE: n.visit(c, f.data);
            ARRIVE_FORWARD: begin
              f = new(f.data, c + 3, p);
              passing.push_back(f);
            end
            default: ;
          endcase
          break;
        end
        if (n.issue_due(c, arriving)) n.visit(c, tq_token(n.issue(c), 0, 0));
        if (c >= n.next_meas) n.measure(c);
        if (loss_cycle >= 0 && n.at_base_from < 0 && n.limit() == n.cfg.base) n.at_base_from = c;
      end
    end

    // THE BLOCK'S INPUT
    valid = 1'b0;
    stray = 1'b0;
    data = '0;
    for (int i = 0; i < flits.size(); i++) begin
      if (flits[i].dest != 0 || flits[i].arrive != c) continue;
      valid = 1'b1;
      data = flits[i].data;
      flits.delete(i);
      break;
    end
    if (!valid && inject.size() > 0 && started) begin
      valid = 1'b1;
      stray = 1'b1;
      data = inject.pop_front();
    end
    vif.in_valid = valid;
    vif.in_data = data;
    if (rst_n) begin
      int dropped;
      void'(dut.lease_step(c, dropped));
      dut.enter(c, in_valid_q, in_data_q, in_stray_q);
      dut.snap(c + 1);
      if (loss_cycle >= 0 && dut_at_base < 0 && dut.limit() == dut.cfg.base) dut_at_base = c + 1;
    end
    in_valid_q = rst_n && valid;
    in_data_q = data;
    in_stray_q = stray;
  endfunction

  // Effective limits and the free budget of every token in flight against the sum of the bases
  function void check_sum(longint c);
    int total = dut.limit(), excess;
    for (int p = 1; p < N; p++) begin
      total += node[p].limit();
      if (node[p].pending && tq_is_token(node[p].pending_in)) total += tq_flit_free(node[p].pending_in);
    end
    foreach (flits[i]) if (tq_is_token(flits[i].data)) total += tq_flit_free(flits[i].data);
    foreach (passing[i]) if (tq_is_token(passing[i].data)) total += tq_flit_free(passing[i].data);
    foreach (dut.held[t]) begin
      if (dut.held[t].what == ARRIVE_DROP || !tq_is_token(dut.held[t].data)) continue;
      total += tq_flit_free(dut.held[t].data);
    end
    if (in_valid_q && tq_is_token(in_data_q)) total += tq_flit_free(in_data_q);
    excess = total - base_sum();
    sum_checked++;
    if (excess > worst_excess) begin
      worst_excess = excess;
      worst_excess_at = c;
    end
    if (excess > 0) begin
      sum_errors++;
      if (sum_errors <= 10)
        err(c, $sformatf("the effective limits and free budget add up to %0d mW, %0d above the sum of the bases %0d (block E=%0d B=%0d Lt=%0d)",
                         total, excess, base_sum(), dut.limit(), dut.borrowed, dut.lent));
    end
  endfunction

  // Free budget of the tokens in flight
  function int free_in_flight();
    int total = 0;
    for (int p = 1; p < N; p++)
      if (node[p].pending && tq_is_token(node[p].pending_in)) total += tq_flit_free(node[p].pending_in);
    foreach (flits[i]) if (tq_is_token(flits[i].data)) total += tq_flit_free(flits[i].data);
    return total;
  endfunction

  function int tokens_in_flight();
    int n = 0;
    for (int p = 1; p < N; p++) if (node[p].pending && tq_is_token(node[p].pending_in)) n++;
    foreach (flits[i]) if (tq_is_token(flits[i].data)) n++;
    foreach (passing[i]) if (tq_is_token(passing[i].data)) n++;
    foreach (dut.held[t]) if (dut.held[t].what != ARRIVE_DROP && tq_is_token(dut.held[t].data)) n++;
    if (in_valid_q && tq_is_token(in_data_q)) n++;
    return n;
  endfunction

  function int lent_by_nodes();
    int n = 0;
    for (int p = 1; p < N; p++) n += node[p].lent;
    return n;
  endfunction

  function int borrowed_by_nodes();
    int n = 0;
    for (int p = 1; p < N; p++) n += node[p].borrowed;
    return n;
  endfunction

  function int claims_of_nodes();
    int n = 0;
    for (int p = 1; p < N; p++) n += node[p].claim;
    return n;
  endfunction

  function void set_demand(int p, int mw);
    node[p].set_demand(mw);
  endfunction

  // Every model instance takes the same pool registers, with its own base and floor
  function void configure_nodes(tq_pool_cfg c);
    for (int p = 1; p < N; p++) begin
      int base = node[p].cfg.base, fl = node[p].cfg.floor_mw;
      bit m = node[p].cfg.master;
      node[p].cfg = c.copy();
      node[p].cfg.base = base;
      node[p].cfg.floor_mw = fl;
      node[p].cfg.master = m;
      node[p].cfg.enable = 1'b1;
    end
  endfunction

  function string describe();
    string s = $sformatf("hops");
    foreach (hop[p]) s = {s, $sformatf(" %0d", hop[p])};
    s = {s, $sformatf(", round trip %0d cycles, bases", round_trip())};
    for (int p = 1; p < N; p++) s = {s, $sformatf(" %0d", node[p].cfg.base)};
    return s;
  endfunction
endclass
