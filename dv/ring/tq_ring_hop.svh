// ONE HOP OF THE RING
// A flit sent in cycle k arrives in k + latency, later by a random extra delay, never together
// with another flit and never later than k + worst. Each entry keeps the flit on the wire and the
// flit the model predicted, which the conservation sum counts.
class tq_ring_hop;
  typedef struct {
    int        at;
    bit [31:0] data;
    bit [31:0] expected;
  } entry_t;

  int     id;
  int     latency;
  int     worst;
  int     loss_ppm;     // random loss of a flit, per million flits
  int     delay_ppm;    // random extra delay, per million flits
  int     drop_count;   // scripted losses still to do
  int     drop_from;    // scripted loss of the next tokens sent from this cycle on
  int     delay_count;  // scripted extra delays still to do
  int     delay_cycles;
  entry_t queue[$];
  int     last_at;

  // HISTORY
  int     lost;
  int     delayed;

  function new(int id, int latency, int worst);
    this.id = id;
    this.latency = latency;
    this.worst = worst;
    loss_ppm = 0;
    delay_ppm = 0;
    drop_count = 0;
    drop_from = 0;
    delay_count = 0;
    delay_cycles = 0;
    last_at = -1;
    lost = 0;
    delayed = 0;
  endfunction

  function void send(int cycle, bit [31:0] data, bit [31:0] expected);
    int     at = cycle + latency;
    int     extra = 0;
    entry_t entry;
    bit     scripted = is_token(data) && drop_count > 0 && cycle >= drop_from;
    if (scripted || (loss_ppm > 0 && $urandom_range(999_999) < loss_ppm)) begin
      if (scripted) drop_count--;
      if (is_token(data)) lost++;
      if (tq_pool_ref::trace) $display("TRACE %0d hop %0d loses %s", cycle, id, flit_str(1, data));
      return;
    end
    if (delay_count > 0) begin
      delay_count--;
      extra = delay_cycles;
    end else if (delay_ppm > 0 && worst > latency && $urandom_range(999_999) < delay_ppm) begin
      extra = $urandom_range(worst - latency, 1);
    end
    if (extra > 0) delayed++;
    at += extra;
    if (at <= last_at) at = last_at + 1;
    if (at > cycle + worst) at = cycle + worst;
    if (at <= last_at) $fatal(1, "hop %0d: no free arrival cycle for a flit sent in cycle %0d", id, cycle);
    entry.at = at;
    entry.data = data;
    entry.expected = expected;
    queue.push_back(entry);
    last_at = at;
  endfunction

  // A flit of another type put on an empty hop, arriving within its latency
  function bit inject(int cycle, bit [31:0] data);
    entry_t entry;
    if (queue.size() != 0) return 0;
    entry.at = max2(int'(cycle + 1 + $urandom_range(latency - 1)), int'(last_at + 1));
    entry.data = data;
    entry.expected = data;
    queue.push_back(entry);
    last_at = entry.at;
    return 1;
  endfunction

  function bit arrive(int cycle, output bit [31:0] data, output bit [31:0] expected);
    data = '0;
    expected = '0;
    if (queue.size() == 0 || queue[0].at != cycle) return 0;
    if (queue[0].at < cycle) $fatal(1, "hop %0d: flit due in cycle %0d was never delivered", id, queue[0].at);
    data = queue[0].data;
    expected = queue[0].expected;
    void'(queue.pop_front());
    return 1;
  endfunction

  function int free_in_flight();
    int sum = 0;
    foreach (queue[i]) if (is_token(queue[i].expected)) sum += flit_free(queue[i].expected);
    return sum;
  endfunction

  function int tokens_in_flight();
    int n = 0;
    foreach (queue[i]) if (is_token(queue[i].expected)) n++;
    return n;
  endfunction

endclass
