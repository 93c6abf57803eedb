// Unit testbench of tq_pool: directed cases with hand-computed results and a visit sweep.
module tb_pool;
  import tq_pkg::*;

  localparam int TOP = 8191;
  localparam int REPORT_LIMIT = 40;
  localparam int SWEEP_CYCLES = 80_000;

  logic              clk;
  logic              rst_n;
  logic              ring_valid_i;
  logic [FLIT_W-1:0] ring_data_i;
  logic              ring_valid_o;
  logic [FLIT_W-1:0] ring_data_o;
  cfg_t              cfg;

  tq_cfg_if cfg_if ();
  tq_pool_if pool_if ();

  tq_pool u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if.unit),
      .pool_if     (pool_if.pool),
      .ring_valid_i(ring_valid_i),
      .ring_data_i (ring_data_i),
      .ring_valid_o(ring_valid_o),
      .ring_data_o (ring_data_o)
  );

  assign cfg_if.cfg        = cfg;
  assign cfg_if.commit     = 1'b0;
  assign cfg_if.bucket_end = 1'b0;
  assign cfg_if.window_end = 1'b0;
  assign cfg_if.period_end = 1'b0;
  assign cfg_if.bucket     = '0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // BOOKKEEPING
  int          cyc;  // the current cycle, counted from the start of the run
  int          errors;
  int          checks;
  int unsigned seed;
  string       test_name;

  // Expected state of a cycle, each group checked only when set
  typedef struct {
    bit loan_set;
    int borrowed;
    int lent;
    int claim;
    bit limit_set;
    int limit;
    bit flags_set;
    bit rejoin;
    bit drain;
    bit epoch_set;
    int epoch;
  } state_check_t;

  // Expectations are booked by the cycle of the event or state they describe.
  logic         [FLIT_W-1:0] exp_flit [int];
  pool_event_t               exp_event[int];
  state_check_t              exp_state[int];

  task automatic fail(string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("[%0d] %s: %s", cyc, test_name, what);
  endtask

  // Ends the current cycle. Inputs are set after the edge, outputs are compared at the falling
  // edge, so every check sees the inputs of its own cycle.
  task automatic tick(int count = 1);
    repeat (count) begin
      @(posedge clk);
      #1;
      cyc++;
      ring_valid_i = 1'b0;
      ring_data_i  = '0;
    end
  endtask

  function automatic logic [FLIT_W-1:0] token(int epoch, int free, int recall);
    token_t flit;
    flit.kind   = FLIT_TOKEN;
    flit.epoch  = EPOCH_W'(epoch);
    flit.free   = POOL_W'(free);
    flit.recall = POOL_W'(recall);
    return flit;
  endfunction

  function automatic logic [FLIT_W-1:0] other(logic [FLIT_TYPE_W-1:0] kind, int payload);
    return {kind, 30'(payload)};
  endfunction

  task automatic expect_flit(int at, logic [FLIT_W-1:0] flit);
    if (exp_flit.exists(at)) fail($sformatf("two flits expected in cycle %0d", at));
    exp_flit[at] = flit;
  endtask

  typedef enum {
    EV_TOKEN,
    EV_DROPPED,
    EV_UNKNOWN,
    EV_LEND,
    EV_BORROW,
    EV_RECALL,
    EV_EXPIRY,
    EV_ISSUE,
    EV_NONE
  } event_e;

  task automatic expect_event(int at, event_e kind, int value = 0);
    pool_event_t e;
    e = exp_event.exists(at) ? exp_event[at] : '0;
    case (kind)
      EV_TOKEN:   e.token = 1'b1;
      EV_DROPPED: e.dropped = 1'b1;
      EV_UNKNOWN: e.unknown = 1'b1;
      EV_LEND:    e.lend = 1'b1;
      EV_BORROW:  e.borrow = 1'b1;
      EV_RECALL:  e.recall = 1'b1;
      EV_EXPIRY: begin
        e.expiry          = 1'b1;
        e.expiry_borrowed = POOL_W'(value);
      end
      EV_ISSUE: begin
        e.issue       = 1'b1;
        e.issue_epoch = EPOCH_W'(value);
      end
      default:    ;
    endcase
    exp_event[at] = e;
  endtask

  // Drives a flit in this cycle. The unit registers it and decides on it in the next cycle, so
  // the arrival events are booked there.
  task automatic send(logic [FLIT_W-1:0] flit);
    ring_valid_i = 1'b1;
    ring_data_i  = flit;
    if (flit[FLIT_W-1-:FLIT_TYPE_W] == FLIT_TOKEN) expect_event(cyc + 1, EV_TOKEN);
    else expect_event(cyc + 1, EV_UNKNOWN);
  endtask

  // A token that is dropped at its decision
  task automatic send_dropped(logic [FLIT_W-1:0] flit);
    send(flit);
    expect_event(cyc + 1, EV_DROPPED);
  endtask

  // A flit that leaves unchanged four cycles later
  task automatic send_through(logic [FLIT_W-1:0] flit);
    send(flit);
    expect_flit(cyc + 4, flit);
  endtask

  // A token that is visited: its result leaves four cycles later.
  task automatic send_visit(logic [FLIT_W-1:0] flit, logic [FLIT_W-1:0] result);
    send(flit);
    expect_flit(cyc + 4, result);
  endtask

  // MONITOR
  function automatic logic [7:0] pulses(pool_event_t e);
    return {e.token, e.dropped, e.unknown, e.lend, e.borrow, e.recall, e.expiry, e.issue};
  endfunction

  // Every cycle the ring output must be exactly as booked for this cycle, and the event and state
  // records exactly as booked for the cycle before, because both leave the unit from registers.
  always @(negedge clk) begin
    logic                      want_valid;
    logic         [FLIT_W-1:0] want_flit;
    pool_event_t               want;
    pool_event_t               seen;
    state_check_t              state;

    want_valid = exp_flit.exists(cyc);
    want_flit  = want_valid ? exp_flit[cyc] : '0;
    checks++;
    if (ring_valid_o !== want_valid || (want_valid && ring_data_o !== want_flit)) begin
      fail($sformatf(
           "ring out %0b %h, expected %0b %h", ring_valid_o, ring_data_o, want_valid, want_flit));
    end
    if (!rst_n && ring_data_o !== '0) fail("ring data driven in reset");
    if (want_valid) exp_flit.delete(cyc);

    want = exp_event.exists(cyc - 1) ? exp_event[cyc-1] : '0;
    seen = pool_if.events;
    if (pulses(seen) !== pulses(want)) begin
      fail($sformatf("event pulses %b, expected %b (token to issue)", pulses(seen), pulses(want)));
    end
    if (want.expiry && seen.expiry_borrowed !== want.expiry_borrowed) begin
      fail($sformatf("expiry value %0d, expected %0d", seen.expiry_borrowed, want.expiry_borrowed));
    end
    if (want.issue && seen.issue_epoch !== want.issue_epoch) begin
      fail($sformatf("issue epoch %0d, expected %0d", seen.issue_epoch, want.issue_epoch));
    end
    if (exp_event.exists(cyc - 1)) exp_event.delete(cyc - 1);

    if (exp_state.exists(cyc - 1)) begin
      state = exp_state[cyc-1];
      exp_state.delete(cyc - 1);
      check_state(state);
    end
  end

  // STATE CHECKS
  // The state record is compared by the monitor in the cycle after the one booked here.
  function automatic state_check_t booked();
    state_check_t want;
    if (exp_state.exists(cyc)) want = exp_state[cyc];
    else want = '{default: 0};
    return want;
  endfunction

  task automatic check_state(state_check_t want);
    checks++;
    if (want.loan_set && (int'(pool_if.state.borrowed) != want.borrowed ||
        int'(pool_if.state.lent) != want.lent || int'(pool_if.state.claim) != want.claim)) begin
      fail($sformatf(
           "B %0d Lt %0d C %0d, expected %0d %0d %0d",
           pool_if.state.borrowed,
           pool_if.state.lent,
           pool_if.state.claim,
           want.borrowed,
           want.lent,
           want.claim
           ));
    end
    if (want.limit_set && int'(pool_if.state.limit) != want.limit) begin
      fail($sformatf("E %0d, expected %0d", int'(pool_if.state.limit), want.limit));
    end
    if (want.flags_set && (pool_if.state.rejoin !== want.rejoin ||
        pool_if.state.drain !== want.drain)) begin
      fail($sformatf(
           "rejoin %0b drain %0b, expected %0b %0b",
           pool_if.state.rejoin,
           pool_if.state.drain,
           want.rejoin,
           want.drain
           ));
    end
    if (want.epoch_set && int'(pool_if.state.epoch) != want.epoch) begin
      fail($sformatf("epoch %0d, expected %0d", pool_if.state.epoch, want.epoch));
    end
  endtask

  task automatic check_loan(int borrowed, int lent, int claim);
    state_check_t want;
    want           = booked();
    want.loan_set  = 1'b1;
    want.borrowed  = borrowed;
    want.lent      = lent;
    want.claim     = claim;
    exp_state[cyc] = want;
  endtask

  // E of this cycle, and the loop limit, which shows the clipped E of the cycle before
  task automatic check_limit(int effective, int loop_limit);
    state_check_t want;
    want           = booked();
    want.limit_set = 1'b1;
    want.limit     = effective;
    exp_state[cyc] = want;
    #1;
    checks++;
    if (int'(pool_if.limit) != loop_limit) begin
      fail($sformatf("loop limit %0d, expected %0d", pool_if.limit, loop_limit));
    end
  endtask

  task automatic check_flags(bit rejoin, bit drain, bit in_use, bit rejoin_out);
    state_check_t want;
    want           = booked();
    want.flags_set = 1'b1;
    want.rejoin    = rejoin;
    want.drain     = drain;
    exp_state[cyc] = want;
    #1;
    checks++;
    if (pool_if.in_use !== in_use || pool_if.rejoin !== rejoin_out) begin
      fail($sformatf(
           "in_use %0b rejoin out %0b, expected %0b %0b",
           pool_if.in_use,
           pool_if.rejoin,
           in_use,
           rejoin_out
           ));
    end
  endtask

  task automatic check_epoch(int epoch);
    state_check_t want;
    want           = booked();
    want.epoch_set = 1'b1;
    want.epoch     = epoch;
    exp_state[cyc] = want;
  endtask

  // SET-UP
  // POOL_LEASE 64 and POOL_ROUND 16 put the thresholds at Q = 64, 80 and 96.
  task automatic defaults();
    cfg                 = '0;
    cfg.pwr_limit       = 16'd10000;
    cfg.pool_enable     = 1'b1;
    cfg.pool_master     = 1'b0;
    cfg.pool_step       = 13'd250;
    cfg.pool_margin     = 16'd500;
    cfg.pool_floor      = 16'd2000;
    cfg.pool_max_borrow = 13'd4000;
    cfg.pool_lease      = 20'd64;
    cfg.pool_round      = 16'd16;
    pool_if.meas_mw     = '0;
    pool_if.meas_valid  = 1'b0;
    pool_if.bound       = 1'b0;
  endtask

  task automatic measure(int mw, bit valid, bit bound);
    pool_if.meas_mw    = MW_W'(mw);
    pool_if.meas_valid = valid;
    pool_if.bound      = bound;
  endtask

  // Holds reset for the given cycles and returns in the first cycle with rst_n high.
  task automatic reset(int cycles = 2);
    rst_n = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  function automatic bit expectations_left();
    return exp_flit.size() != 0 || exp_event.size() != 0 || exp_state.size() != 0;
  endfunction

  task automatic drop_expectations();
    exp_flit.delete();
    exp_event.delete();
    exp_state.delete();
  endtask

  task automatic begin_test(string name, bit master = 1'b0);
    test_name = name;
    if (expectations_left()) begin
      fail("expectations left over from the last test");
      drop_expectations();
    end
    defaults();
    cfg.pool_master = master;
    reset();
  endtask

  task automatic end_test(int settle = 6);
    tick(settle);
    if (expectations_left()) begin
      fail($sformatf(
           "%0d flits, %0d events and %0d states expected but never due",
           exp_flit.size(),
           exp_event.size(),
           exp_state.size()
           ));
      drop_expectations();
    end
  endtask

  // Leaves rejoin with two tokens of the given epoch, the second visited without a move because
  // no measurement is valid. Returns in the cycle the second token leaves, three cycles after
  // it was taken.
  task automatic join_ring(int epoch);
    send_dropped(token(epoch, 0, 0));
    tick();
    send_visit(token(epoch, 0, 0), token(epoch, 0, 0));
    tick(4);
  endtask

  // A directed visit: the measurement it sees, the token sent and the token it must leave, the
  // event it counts (EV_NONE for none) and the loan after it
  typedef struct {
    int mw;
    bit valid;
    bit bound;
  } measurement_t;

  typedef struct {
    int free;
    int recall;
  } amounts_t;

  typedef struct {
    int borrowed;
    int lent;
    int claim;
  } loan_t;

  // Sends a token in t that the instance takes in t+1, checks the event of the visit in t+3, and
  // returns in t+4 with the new loan state checked.
  task automatic visit(int epoch, measurement_t seen, amounts_t sent, amounts_t left,
                       event_e counted, loan_t loan);
    measure(seen.mw, seen.valid, seen.bound);
    send_visit(token(epoch, sent.free, sent.recall), token(epoch, left.free, left.recall));
    if (counted != EV_NONE) expect_event(cyc + 3, counted);
    tick(4);
    check_loan(loan.borrowed, loan.lent, loan.claim);
  endtask

  // TESTS
  // Rejoin after reset: a flit in the first cycle, the first token dropped, the second taken.
  task automatic test_rejoin_tokens();
    int r;
    begin_test("rejoin by the second token");
    r = cyc;
    send_through(other(2'b10, 32'h1234));
    check_flags(1, 0, 1, 1);
    check_limit(2000, 2000);
    tick();
    send_dropped(token(4, 700, 20));
    tick();
    send_through(other(2'b00, 5));  // unknown flits are not tokens
    tick();
    check_flags(1, 0, 1, 1);
    send_visit(token(9, 100, 50), token(9, 100, 50));
    tick();
    check_flags(1, 0, 1, 1);  // r + 4: the second token is decided on now
    tick();
    check_flags(0, 0, 1, 1);
    check_epoch(9);
    check_limit(10000, 2000);
    tick();
    check_flags(0, 0, 1, 0);
    check_limit(10000, 10000);
    if (cyc != r + 6) fail("rejoin test lost its cycle count");
    end_test();

    // A disabled instance forwards the second token, and leaves rejoin all the same.
    begin_test("disabled rejoin by the second token");
    cfg.pool_enable = 1'b0;
    send_dropped(token(3, 0, 0));
    tick();
    check_flags(1, 0, 1, 1);
    send_through(token(3, 40, 0));
    tick();
    check_flags(1, 0, 1, 1);
    tick();
    check_flags(0, 0, 1, 1);
    check_epoch(0);
    check_limit(10000, 2000);
    tick();
    check_flags(0, 0, 0, 0);
    check_limit(10000, 10000);
    end_test();
  endtask

  // Rejoin left by the idle count, cleared at the drop of the first token.
  task automatic test_rejoin_timer();
    int r;
    begin_test("rejoin by the idle count");
    r = cyc;
    tick(4);
    send_dropped(token(0, 0, 0));  // dropped in r + 5, so Q is 0 again in r + 6
    tick(2);
    tick(95);
    check_flags(1, 0, 1, 1);  // r + 101: Q = 95
    tick();
    check_flags(1, 0, 1, 1);  // Q = 96, rejoin ends with this cycle
    check_limit(2000, 2000);
    tick();
    check_flags(0, 0, 1, 1);
    check_limit(10000, 2000);
    tick();
    check_limit(10000, 10000);
    if (cyc != r + 104) fail("timer test lost its cycle count");
    // A token now is taken at once.
    send_visit(token(2, 10, 0), token(2, 10, 0));
    end_test();

    // With no token at all, Q counts from 0 in the first cycle after reset.
    begin_test("rejoin by the idle count from reset");
    r = cyc;
    tick(96);
    check_flags(1, 0, 1, 1);
    tick();
    check_flags(0, 0, 1, 1);
    check_limit(10000, 2000);
    end_test();
  endtask

  // Every row of the visit table for a lender, with the claim and the short target.
  task automatic test_lender_visits();
    begin_test("lender visits");
    join_ring(7);

    // Return and lend: x = min(250, 8000, 8000, 7941 - 100)
    visit(7, '{1000, 1, 0}, '{100, 0}, '{350, 0}, EV_LEND, '{0, 250, 0});
    check_limit(9750, 10000);
    tick();
    check_limit(9750, 9750);

    // Keep with a surplus: x = min(250, 7750, 7750, 7941)
    visit(7, '{1000, 1, 0}, '{0, 0}, '{250, 0}, EV_LEND, '{0, 500, 0});

    // Recall while bound: T = Lt = 500, y = min(250, 500, 100), z = min(400, 8191)
    visit(7, '{10000, 1, 1}, '{100, 0}, '{0, 400}, EV_RECALL, '{0, 400, 400});
    check_limit(9600, 9500);

    // Take back 250 of a paid recall: the claim shrinks by 250 and nothing more is missing.
    visit(7, '{10000, 1, 1}, '{400, 400}, '{150, 150}, EV_NONE, '{0, 150, 150});

    // Take back the rest: Lt and C both reach 0.
    visit(7, '{10000, 1, 1}, '{150, 150}, '{0, 0}, EV_NONE, '{0, 0, 0});
    check_limit(10000, 9850);

    // Lend, then recall, then keep, which drops the claim: R = 230 - min(200, 230).
    visit(7, '{1000, 1, 0}, '{0, 0}, '{250, 0}, EV_LEND, '{0, 250, 0});
    visit(7, '{10000, 1, 1}, '{50, 0}, '{0, 200}, EV_RECALL, '{0, 200, 200});
    visit(7, '{1000, 1, 0}, '{0, 230}, '{250, 30}, EV_LEND, '{0, 450, 0});

    // Short with a surplus: E = 2400 - 450 = 1950, T = min(450, 50), y = 30, z = 20.
    cfg.pwr_limit = 16'd2400;
    visit(7, '{0, 1, 0}, '{30, 0}, '{0, 20}, EV_RECALL, '{0, 420, 20});
    check_limit(1980, 1950);
    tick();

    // Neither short, wanting nor with a surplus: Keep drops the claim and moves nothing.
    cfg.pwr_limit = 16'd10000;
    visit(7, '{0, 0, 0}, '{60, 20}, '{60, 0}, EV_NONE, '{0, 420, 0});
    end_test();
  endtask

  // Borrow, pay a recall, the max-borrow bound and return-and-lend from a borrower.
  task automatic test_borrower_visits();
    begin_test("borrower visits");
    join_ring(1);

    // Borrow: y = min(250, 1000 - 200, 4000)
    visit(1, '{10000, 1, 1}, '{1000, 200}, '{750, 200}, EV_BORROW, '{250, 0, 0});
    check_limit(10250, 10000);
    tick();
    check_limit(10250, 10250);

    // Pay a recall while bound: p = min(250, 250, 300 - 100)
    visit(1, '{10000, 1, 1}, '{100, 300}, '{300, 300}, EV_NONE, '{50, 0, 0});
    visit(1, '{10000, 1, 1}, '{100, 300}, '{150, 300}, EV_NONE, '{0, 0, 0});

    // No borrow while R > F
    visit(1, '{10000, 1, 1}, '{100, 300}, '{100, 300}, EV_NONE, '{0, 0, 0});

    // Borrow up to POOL_MAX_BORROW 300: 250, then 50, then nothing.
    cfg.pool_max_borrow = 13'd300;
    visit(1, '{10000, 1, 1}, '{5000, 0}, '{4750, 0}, EV_BORROW, '{250, 0, 0});
    visit(1, '{10000, 1, 1}, '{5000, 0}, '{4950, 0}, EV_BORROW, '{300, 0, 0});
    visit(1, '{10000, 1, 1}, '{5000, 0}, '{5000, 0}, EV_NONE, '{300, 0, 0});

    // Not bound: no borrow even when over the limit.
    visit(1, '{12000, 1, 0}, '{5000, 0}, '{5000, 0}, EV_NONE, '{300, 0, 0});

    // Return and lend: E = 10300, x = 250 returns 250 of B; then E = 10050, x = 250 returns
    // the last 50 and lends 200.
    visit(1, '{1000, 1, 0}, '{0, 0}, '{250, 0}, EV_LEND, '{50, 0, 0});
    visit(1, '{1000, 1, 0}, '{0, 0}, '{250, 0}, EV_LEND, '{0, 200, 0});
    check_limit(9800, 10050);

    // The lend stops at the floor: E - G = 9800 - 9700 = 100.
    cfg.pool_floor = 16'd9700;
    visit(1, '{1000, 1, 0}, '{0, 0}, '{100, 0}, EV_LEND, '{0, 300, 0});
    visit(1, '{1000, 1, 0}, '{0, 0}, '{0, 0}, EV_NONE, '{0, 300, 0});
    end_test();
  endtask

  // Take back and recall: the claim shrinks by what is taken, grows to the target, and R stops
  // at 8191.
  task automatic test_take_back();
    begin_test("take back and recall");
    join_ring(2);
    cfg.pool_step = 13'd600;
    visit(2, '{1000, 1, 0}, '{0, 0}, '{600, 0}, EV_LEND, '{0, 600, 0});
    cfg.pool_step = 13'd250;

    // Bound: T = 600, y = 0, z = min(600, 8191 - 8100) = 91
    visit(2, '{10000, 1, 1}, '{0, 8100}, '{0, 8191}, EV_RECALL, '{0, 600, 91});

    // R full: z = 0, nothing counted
    visit(2, '{10000, 1, 1}, '{0, 8191}, '{0, 8191}, EV_NONE, '{0, 600, 91});

    // y = min(250, 600, 300) = 250, c = min(91, 250) = 91, R = 400 - 91 = 309,
    // z = min(600 - 250 - 0, 8191 - 309) = 350: Lt = 350, C = 350, R = 659
    visit(2, '{10000, 1, 1}, '{300, 400}, '{50, 659}, EV_RECALL, '{0, 350, 350});

    // y = min(250, 350, 700) = 250, c = 250, C = 100, R = 400, z = min(0, ...): Lt = 100
    visit(2, '{10000, 1, 1}, '{700, 650}, '{450, 400}, EV_NONE, '{0, 100, 100});

    // A claim above R: y = 40, c = 40, C = 60, R = max(10 - 40, 0) = 0, z = 0
    visit(2, '{10000, 1, 1}, '{40, 10}, '{0, 0}, EV_NONE, '{0, 60, 60});
    end_test();
  endtask

  // A recall paid by a borrower and taken by the lender, round a ring of two played by hand.
  task automatic test_recall_paid();
    begin_test("recall paid and taken");
    join_ring(5);
    visit(5, '{1000, 1, 0}, '{0, 0}, '{250, 0}, EV_LEND, '{0, 250, 0});

    // The lender is bound and asks for its 250 back: F = 0, so y = 0 and z = 250.
    visit(5, '{10000, 1, 1}, '{0, 0}, '{0, 250}, EV_RECALL, '{0, 250, 250});

    // A borrower downstream paid 200 of it (F = 200, R = 250). The lender takes the 200.
    visit(5, '{10000, 1, 1}, '{200, 250}, '{0, 50}, EV_NONE, '{0, 50, 50});

    // The rest is paid and taken.
    visit(5, '{10000, 1, 1}, '{50, 50}, '{0, 0}, EV_NONE, '{0, 0, 0});
    check_limit(10000, 9950);
    end_test();

    // The borrower's side: it pays even while bound, and borrows again once R <= F.
    begin_test("recall paid by a borrower");
    join_ring(5);
    visit(5, '{10000, 1, 1}, '{600, 0}, '{350, 0}, EV_BORROW, '{250, 0, 0});
    visit(5, '{10000, 1, 1}, '{0, 250}, '{250, 250}, EV_NONE, '{0, 0, 0});
    visit(5, '{10000, 1, 1}, '{0, 250}, '{0, 250}, EV_NONE, '{0, 0, 0});
    visit(5, '{10000, 1, 1}, '{400, 250}, '{250, 250}, EV_BORROW, '{150, 0, 0});
    end_test();
  endtask

  // Disabling drains the loan through the token, and the instance then forwards tokens.
  task automatic test_drain();
    int d;
    begin_test("drain of a borrower");
    join_ring(6);
    visit(6, '{10000, 1, 1}, '{1000, 0}, '{750, 0}, EV_BORROW, '{250, 0, 0});
    cfg.pool_enable = 1'b0;
    d = cyc;
    check_flags(0, 1, 1, 0);
    check_limit(10250, 10000);

    // Hand back p = min(250, 250, 8191 - 8100), then the rest.
    visit(6, '{10000, 1, 1}, '{8100, 0}, '{8191, 0}, EV_NONE, '{159, 0, 0});
    check_flags(0, 1, 1, 0);
    visit(6, '{10000, 1, 1}, '{0, 0}, '{159, 0}, EV_NONE, '{0, 0, 0});
    check_flags(0, 0, 1, 0);
    check_limit(10000, 10159);
    send_through(token(9, 11, 12));
    tick(3);
    check_epoch(6);
    if (cyc != d + 11) fail("drain test lost its cycle count");
    end_test();

    begin_test("drain of a lender");
    join_ring(6);
    visit(6, '{1000, 1, 0}, '{100, 0}, '{350, 0}, EV_LEND, '{0, 250, 0});
    cfg.pool_enable = 1'b0;

    // Take back with T = Lt = 250: y = 100, z = 150.
    visit(6, '{0, 0, 0}, '{100, 0}, '{0, 150}, EV_RECALL, '{0, 150, 150});
    check_flags(0, 1, 1, 0);
    visit(6, '{0, 0, 0}, '{150, 150}, '{0, 0}, EV_NONE, '{0, 0, 0});
    check_flags(0, 0, 1, 0);
    send_through(token(6, 3, 3));
    tick();
    check_flags(0, 0, 0, 0);
    end_test();
  endtask

  // A token arriving during a visit is dropped, an unknown flit is not.
  task automatic test_busy();
    begin_test("token during a visit");
    join_ring(3);
    measure(1000, 1, 0);
    send_visit(token(3, 0, 0), token(3, 250, 0));
    expect_event(cyc + 3, EV_LEND);
    tick();
    send_dropped(token(3, 7, 7));
    tick();
    send_through(other(2'b11, 99));
    tick();
    send_visit(token(3, 0, 0), token(3, 250, 0));  // decided in the cycle after the write
    expect_event(cyc + 3, EV_LEND);
    tick();
    check_loan(0, 250, 0);
    send_dropped(token(3, 1, 1));
    tick();
    send_dropped(token(3, 2, 2));
    tick(2);
    check_loan(0, 500, 0);
    end_test();
  endtask

  // The master drops every token before its first issue, issues at Q = 96, and then drops
  // tokens of another epoch.
  task automatic test_master();
    int r;
    begin_test("master issue and epochs", 1'b1);
    r = cyc;
    send_dropped(token(0, 0, 0));
    tick(5);
    send_dropped(token(1, 0, 0));  // its own next epoch, but not yet issued
    tick(91);
    check_flags(1, 0, 1, 1);
    expect_event(cyc, EV_ISSUE, 1);  // r + 96
    expect_flit(cyc + 3, token(1, 0, 0));
    tick();
    check_flags(0, 0, 1, 1);
    check_epoch(1);
    tick(3);
    send_dropped(token(0, 0, 0));  // r + 100
    tick(2);
    send_visit(token(1, 20, 0), token(1, 20, 0));  // r + 102, taken in r + 103
    tick(2);
    // The lease ends in r + 168 without a loan, so no expiry is raised.
    tick(80);
    check_loan(0, 0, 0);  // r + 184, restore of nothing
    tick(15);
    // r + 199: a flit decided on in r + 200 delays the issue by one cycle.
    send_through(other(2'b00, 1));
    tick(2);
    expect_event(cyc, EV_ISSUE, 2);
    expect_flit(cyc + 3, token(2, 0, 0));
    if (cyc != r + 201) fail("master test lost its cycle count");
    tick();
    check_epoch(2);
    end_test();

    // Becoming the active master clears Q and drops tokens until its own issue.
    begin_test("becoming the master");
    join_ring(4);  // the second token is taken in r + 1
    r = cyc - 4;
    tick(20);
    cfg.pool_master = 1'b1;  // r + 24, Q = 0 in r + 25
    tick(2);
    send_dropped(token(4, 0, 0));  // r + 26
    tick(95);
    expect_event(cyc, EV_ISSUE, 5);  // r + 121
    expect_flit(cyc + 3, token(5, 0, 0));
    end_test();

    // A long-idle instance made the active master does not issue at once.
    begin_test("idle instance made the master");
    cfg.pool_master = 1'b1;
    cfg.pool_enable = 1'b0;
    r = cyc;
    tick(120);
    cfg.pool_enable = 1'b1;  // r + 120, Q = 120 now and 0 in r + 121
    tick(97);
    expect_event(cyc, EV_ISSUE, 1);  // r + 217
    expect_flit(cyc + 3, token(1, 0, 0));
    tick();
    check_flags(0, 0, 1, 0);
    end_test();
  endtask

  // A master rise k cycles after a token arrives in t, for k = 0 to 5. The token is dropped for
  // k < 2. For k = 2 and 3 the rise meets the visit, whose borrow leaves the ring with B = 0 in
  // t + 4. From k = 4 the visit has written B = 500 and the rise drops it.
  task automatic test_master_rise();
    for (int k = 0; k < 6; k++) begin
      begin_test($sformatf("master rise %0d cycles after the token", k));
      join_ring(6);
      visit(6, '{20000, 1, 1}, '{1000, 0}, '{750, 0}, EV_BORROW, '{250, 0, 0});
      if (k < 2) begin
        send_dropped(token(6, 750, 0));
      end else begin
        send_visit(token(6, 750, 0), token(6, 500, 0));
        expect_event(cyc + 3, EV_BORROW);
      end
      tick(k);
      cfg.pool_master = 1'b1;
      if (k < 4) begin
        tick(4 - k);
        check_loan(0, 0, 0);  // t + 4
      end else begin
        check_loan(500, 0, 0);
      end
      tick(2);
      check_loan(0, 0, 0);
      check_limit(10000, 10000);
      end_test();
    end
  endtask

  // Lease expiry and restore at their exact cycles, and ENABLE clearing Q.
  task automatic test_lease();
    int t;
    begin_test("lease expiry of a borrower");
    join_ring(8);
    t = cyc + 1;
    // Taken in t, Q = 0 in t + 1
    visit(8, '{10000, 1, 1}, '{1000, 0}, '{750, 0}, EV_BORROW, '{250, 0, 0});
    tick(61);
    check_loan(250, 0, 0);  // t + 64
    expect_event(cyc + 1, EV_EXPIRY, 250);
    tick();
    check_loan(250, 0, 0);  // t + 65: Q = 64
    check_limit(10250, 10250);
    tick();
    check_loan(0, 0, 0);
    check_limit(10000, 10250);
    tick();
    check_limit(10000, 10000);
    end_test();

    begin_test("restore of a lender");
    join_ring(8);
    visit(8, '{1000, 1, 0}, '{0, 0}, '{250, 0}, EV_LEND, '{0, 250, 0});
    t = cyc + 1;
    visit(8, '{10000, 1, 1}, '{0, 0}, '{0, 250}, EV_RECALL, '{0, 250, 250});  // taken in t
    tick(78);
    check_loan(0, 250, 250);  // t + 81: Q = 80
    check_limit(9750, 9750);
    tick();
    check_loan(0, 0, 0);
    check_limit(10000, 9750);
    tick();
    check_limit(10000, 10000);
    end_test();

    // Enabling an instance without a loan clears Q, which here delays the end of rejoin.
    begin_test("enable clears the idle count");
    t = cyc;
    cfg.pool_enable = 1'b0;
    tick(50);
    cfg.pool_enable = 1'b1;  // t + 50, Q = 0 in t + 51
    tick(96);
    check_flags(1, 0, 1, 1);  // t + 146: Q = 95
    tick();
    check_flags(1, 0, 1, 1);  // Q = 96, rejoin ends with this cycle
    tick();
    check_flags(0, 0, 1, 1);
    check_limit(10000, 2000);
    if (cyc != t + 148) fail("enable test lost its cycle count");
    end_test();
  endtask

  // The loop limit is clip(E, 0, 65535) one cycle after E.
  task automatic test_limit();
    begin_test("limit clip above");
    join_ring(0);
    visit(0, '{10000, 1, 1}, '{1000, 0}, '{750, 0}, EV_BORROW, '{250, 0, 0});
    cfg.pwr_limit = 16'd65535;
    check_limit(65785, 10000);
    tick();
    check_limit(65785, 65535);
    cfg.pwr_limit = 16'd65285;
    check_limit(65535, 65535);
    tick();
    cfg.pwr_limit = 16'd65284;
    check_limit(65534, 65535);
    tick();
    check_limit(65534, 65534);
    end_test();

    begin_test("limit clip below and a negative recall");
    join_ring(0);
    visit(0, '{1000, 1, 0}, '{0, 0}, '{250, 0}, EV_LEND, '{0, 250, 0});
    cfg.pwr_limit  = 16'd100;
    cfg.pool_floor = 16'd50;
    measure(0, 0, 0);
    check_limit(-150, 10000);
    tick();
    check_limit(-150, 0);

    // Short: T = min(250, 50 + 150) = 200, y = min(250, 200, 100) = 100, z = 100.
    visit(0, '{0, 0, 0}, '{100, 0}, '{0, 100}, EV_RECALL, '{0, 150, 100});
    check_limit(-50, 0);
    tick();
    check_limit(-50, 0);
    // T = min(150, 50 + 50) = 100, y = 100, c = 100, z = 0
    visit(0, '{0, 0, 0}, '{120, 100}, '{20, 0}, EV_NONE, '{0, 50, 0});
    check_limit(50, 0);
    tick();
    check_limit(50, 50);
    end_test();
  endtask

  // Reset during a visit loses the visit and the flits in flight.
  task automatic test_reset_visit();
    begin_test("reset in the first visit cycle");
    join_ring(11);
    measure(1000, 1, 0);
    send(token(11, 0, 0));
    tick(2);
    rst_n = 1'b0;
    send(token(11, 0, 0));  // dropped in reset without a count
    exp_event.delete(cyc + 1);
    tick();
    rst_n = 1'b1;
    check_flags(1, 0, 1, 1);
    check_loan(0, 0, 0);
    check_epoch(0);
    check_limit(2000, 2000);
    end_test();

    begin_test("reset in the write cycle");
    join_ring(11);
    measure(1000, 1, 0);
    send_through(other(2'b10, 77));  // due in the reset cycle, never driven
    exp_flit.delete(cyc + 4);
    tick();
    send(token(11, 0, 0));
    tick(3);
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    check_loan(0, 0, 0);
    check_flags(1, 0, 1, 1);
    end_test();

    // A token held in the input register when reset begins is neither counted nor decided on.
    begin_test("reset with a flit in the input register");
    join_ring(11);
    measure(1000, 1, 0);
    send(token(11, 0, 0));
    exp_event.delete(cyc + 1);
    tick();
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    check_flags(1, 0, 1, 1);
    check_epoch(0);
    end_test();
  endtask

  // A borrower returns down to the top of the dead band and then makes no move, at both edges.
  task automatic test_dead_band();
    begin_test("dead band");
    join_ring(3);

    // Borrow: M + MARGIN = 10500 >= E = 10000
    visit(3, '{10000, 1, 1}, '{1000, 0}, '{750, 0}, EV_BORROW, '{250, 0, 0});

    // E = 10250, S = 10250 - 1000 - 9100 = 150 is returned.
    visit(3, '{9100, 1, 1}, '{750, 0}, '{900, 0}, EV_LEND, '{100, 0, 0});

    // E = 10100 = M + 2 x MARGIN: no move at consecutive visits, bound or not.
    visit(3, '{9100, 1, 1}, '{900, 0}, '{900, 0}, EV_NONE, '{100, 0, 0});
    visit(3, '{9100, 1, 1}, '{900, 0}, '{900, 0}, EV_NONE, '{100, 0, 0});
    visit(3, '{9100, 1, 0}, '{900, 0}, '{900, 0}, EV_NONE, '{100, 0, 0});

    // Lower edge: M + MARGIN = 10099 is just short of a want, 10100 wants.
    visit(3, '{9599, 1, 1}, '{900, 0}, '{900, 0}, EV_NONE, '{100, 0, 0});
    visit(3, '{9600, 1, 1}, '{900, 0}, '{650, 0}, EV_BORROW, '{350, 0, 0});

    // Upper edge at E = 10350: M = 9350 is in the band, M = 9349 has a surplus of 1.
    visit(3, '{9350, 1, 0}, '{650, 0}, '{650, 0}, EV_NONE, '{350, 0, 0});
    visit(3, '{9350, 1, 0}, '{650, 0}, '{650, 0}, EV_NONE, '{350, 0, 0});
    visit(3, '{9349, 1, 0}, '{650, 0}, '{651, 0}, EV_LEND, '{349, 0, 0});

    // A recall is still paid from inside the band: p = min(250, 349, 400 - 100).
    visit(3, '{9350, 1, 0}, '{100, 400}, '{350, 400}, EV_NONE, '{99, 0, 0});
    end_test();
  endtask

  // Keep takes back what lies above max(H, R - min(C, R)) before it lends, and never less.
  task automatic test_keep_take();
    begin_test("take-back of a full token");
    join_ring(4);
    visit(4, '{1000, 1, 0}, '{0, 0}, '{250, 0}, EV_LEND, '{0, 250, 0});

    // H = 7941 < F = 8000 < R = 8100: nothing lies above both, and there is no room to lend.
    visit(4, '{1000, 1, 0}, '{8000, 8100}, '{8000, 8100}, EV_NONE, '{0, 250, 0});

    // With a surplus a full token is still emptied first: w = min(250, 250, 8100 - 7941).
    visit(4, '{1000, 1, 0}, '{8100, 0}, '{7941, 0}, EV_NONE, '{0, 91, 0});

    // Above R when R > H: w = min(250, 91, 8191 - 8000)
    visit(4, '{0, 0, 0}, '{8191, 8000}, '{8100, 8000}, EV_NONE, '{0, 0, 0});

    // Lend, then recall with T = Lt = 250: y = 50, z = 200.
    visit(4, '{1000, 1, 0}, '{0, 0}, '{250, 0}, EV_LEND, '{0, 250, 0});
    visit(4, '{10000, 1, 1}, '{50, 0}, '{0, 200}, EV_RECALL, '{0, 200, 200});

    // In the band at E = 9800: the claim is dropped first, R = 8100 - 200 = 7900 < H, so
    // w = min(250, 200, 8191 - 7941) = 200.
    visit(4, '{8800, 1, 1}, '{8191, 8100}, '{7991, 7900}, EV_NONE, '{0, 0, 0});
    end_test();
  endtask

  // A lend of the instance's own budget fills the token to H only, and a return of borrowed budget
  // goes up to 8191.
  task automatic test_lend_room();
    begin_test("lend up to H");
    join_ring(5);

    // Return and lend with B = 0: x = min(250, 8000, 8000, 7941 - 7800)
    visit(5, '{1000, 1, 0}, '{7800, 0}, '{7941, 0}, EV_LEND, '{0, 141, 0});

    // Keep at H has neither room nor anything above H.
    visit(5, '{1000, 1, 0}, '{7941, 0}, '{7941, 0}, EV_NONE, '{0, 141, 0});

    // Keep below H: x = min(250, 7859, 7859, 7941 - 7850)
    visit(5, '{1000, 1, 0}, '{7850, 0}, '{7941, 0}, EV_LEND, '{0, 232, 0});

    // A larger step lowers H: D = 1000, H = 7191, x = min(1000, 7768, 7768, 7191 - 7000)
    cfg.pool_step = 13'd1000;
    visit(5, '{1000, 1, 0}, '{7000, 0}, '{7191, 0}, EV_LEND, '{0, 423, 0});
    end_test();

    begin_test("return up to 8191");
    join_ring(5);
    visit(5, '{10000, 1, 1}, '{1000, 0}, '{750, 0}, EV_BORROW, '{250, 0, 0});

    // U = min(8191, max(7941, 8250)): x = min(250, 8250, 8250, 8191 - 8000)
    visit(5, '{1000, 1, 0}, '{8000, 0}, '{8191, 0}, EV_LEND, '{59, 0, 0});

    // B = 59 > H - F = 41: U = 7959, x = min(250, 8059, 8059, 59) returns exactly B and lends
    // nothing.
    visit(5, '{1000, 1, 0}, '{7900, 0}, '{7959, 0}, EV_LEND, '{0, 0, 0});

    // With Lt = 0 and B = 0, Return and lend has no room above H: x = 7941 - 7959 < 0.
    visit(5, '{1000, 1, 0}, '{7959, 0}, '{7959, 0}, EV_NONE, '{0, 0, 0});

    // A loan of 100 at F = H: U = 8041, x = min(250, 8100, 8100, 100).
    cfg.pool_max_borrow = 13'd100;
    visit(5, '{10000, 1, 1}, '{1000, 0}, '{900, 0}, EV_BORROW, '{100, 0, 0});
    visit(5, '{1000, 1, 0}, '{7941, 0}, '{8041, 0}, EV_LEND, '{0, 0, 0});

    // B = 100 < H - F = 141: U = H, x = min(250, 8100, 8100, 141) returns B and lends 41 up to H.
    visit(5, '{10000, 1, 1}, '{1000, 0}, '{900, 0}, EV_BORROW, '{100, 0, 0});
    visit(5, '{1000, 1, 0}, '{7800, 0}, '{7941, 0}, EV_LEND, '{0, 41, 0});
    end_test();
  endtask

  // An expiry drops B and reports it, and an instance without a loan raises none.
  task automatic test_expiry_loan();
    int t;
    begin_test("lease expiry with and without a loan");
    join_ring(9);
    t = cyc - 3;  // the second token was taken in t, so Q = 64 in t + 65
    repeat (100) begin
      #1;
      checks++;
      if (pool_if.events.expiry !== 1'b0) fail("lease expiry raised without a loan");
      tick();
    end
    check_loan(0, 0, 0);

    t = cyc + 1;
    visit(9, '{10000, 1, 1}, '{1000, 0}, '{750, 0}, EV_BORROW, '{250, 0, 0});
    tick(61);
    expect_event(cyc + 1, EV_EXPIRY, 250);  // t + 65
    tick();
    #1;
    checks++;
    if (pool_if.events.expiry !== 1'b0) fail("lease expiry out in its own cycle");
    tick();
    #1;
    checks++;
    if (pool_if.events.expiry !== 1'b1 || int'(pool_if.events.expiry_borrowed) != 250) begin
      fail($sformatf(
           "lease expiry %0b with %0d out in t + 66, expected 1 with 250",
           pool_if.events.expiry,
           pool_if.events.expiry_borrowed
           ));
    end
    check_loan(0, 0, 0);
    if (cyc != t + 66) fail("expiry test lost its cycle count");
    end_test();
  endtask

  // Nothing driven into the unit reaches its records, its loop outputs or its ring output
  // within the cycle, and an arrival shows on the event record in the cycle after.
  typedef logic [$bits(pool_event_t)+$bits(pool_state_t)+MW_W+3+FLIT_W-1:0] outputs_t;

  function automatic outputs_t outputs();
    return {
      pool_if.events,
      pool_if.state,
      pool_if.limit,
      pool_if.in_use,
      pool_if.rejoin,
      ring_valid_o,
      ring_data_o
    };
  endfunction

  task automatic test_boundary();
    outputs_t snapshot;
    begin_test("registered boundary");
    join_ring(2);
    #1;
    snapshot = outputs();
    send_visit(token(2, 300, 0), token(2, 300, 0));
    cfg.pwr_limit  = 16'd12000;
    cfg.pool_lease = 20'd1;
    measure(100, 1, 1);
    check_limit(12000, 10000);
    checks++;
    if (outputs() !== snapshot) fail("an input of the cycle reached an output");
    if (pool_if.events.token !== 1'b0) fail("token event out in the arrival cycle");
    measure(0, 0, 0);
    cfg.pool_lease = 20'd64;
    tick();
    checks++;
    if (pool_if.events.token !== 1'b0) fail("token event out in the cycle of the decision");
    if (int'(pool_if.state.limit) != 12000) fail("state record not one cycle late");
    tick();
    checks++;
    if (pool_if.events.token !== 1'b1) fail("token event not out in the cycle after the decision");
    end_test();
  endtask

  // SWEEP
  // Random tokens, measurements and registers against a model written from the visit table.
  // The lease is long and tokens come often, so no lease runs out.
  // Branches of take back and recall that the sweep must reach
  int capped_claims;  // z limited by 8191 - R
  int claims_over_take;  // C >= y with R < y
  int targets_taken;  // y = T
  int short_targets;  // T = G - E below Lt
  int full_takes;  // Keep takes back above max(H, R)
  int band_visits;  // measured inside the dead band
  int room_lends;  // a lend of a step less than D, held to H
  int loan_returns;  // x = B < D with B > H - F, held by U - F
  int loan_lends;  // a return that also lends, held to H

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic void take_back(inout loan_t s, inout int free, inout int recall, input int d,
                                    input int target, inout bit recalled);
    int y;
    int c;
    int z;
    y = min2(d, min2(target, free));
    if (s.claim >= y && recall < y) claims_over_take++;
    if (y == target) targets_taken++;
    if (target - y - (s.claim - min2(
            s.claim, y
        )) > TOP - (recall - min2(
            min2(s.claim, y), recall
        )) && recall - min2(
            min2(s.claim, y), recall
        ) < TOP) begin
      capped_claims++;
    end
    s.lent -= y;
    free -= y;
    c = min2(s.claim, y);
    s.claim -= c;
    recall -= min2(c, recall);
    z = min2(target - y - s.claim, TOP - recall);
    if (z > 0) begin
      s.claim += z;
      recall += z;
      recalled = 1'b1;
    end
  endfunction

  function automatic void model_visit(inout loan_t s, inout int free, inout int recall,
                                      input cfg_t k, input int m, input bit v, input bit bound,
                                      output bit lend, output bit borrow, output bit recalled);
    int e;
    int d;
    int g;
    int surplus_mw;
    bit wants;
    bit surplus;
    bit short_now;
    bit drain;
    int x;
    int y;
    int p;
    int h;
    int w;
    int kept;
    int top;
    e          = int'(k.pwr_limit) + s.borrowed - s.lent;
    d          = int'(k.pool_step);
    g          = int'(k.pool_floor);
    h          = TOP - d;
    surplus_mw = e - 2 * int'(k.pool_margin) - m;
    wants      = v && bound && m + int'(k.pool_margin) >= e;
    surplus    = v && m + 2 * int'(k.pool_margin) < e;
    if (v && m + int'(k.pool_margin) < e && !surplus) band_visits++;
    short_now = e < g;
    drain     = !k.pool_enable && (s.borrowed > 0 || s.lent > 0);
    lend      = 1'b0;
    borrow    = 1'b0;
    recalled  = 1'b0;
    if (!k.pool_enable && !drain) return;
    if (drain && s.borrowed > 0) begin
      p = min2(d, min2(s.borrowed, TOP - free));
      s.borrowed -= p;
      free += p;
    end else if (drain) begin
      take_back(s, free, recall, d, s.lent, recalled);
    end else if (s.borrowed > 0 && recall > free) begin
      p = min2(d, min2(s.borrowed, recall - free));
      s.borrowed -= p;
      free += p;
    end else if (s.lent == 0 && surplus) begin
      top = min2(TOP, max2(h, free + s.borrowed));
      x   = min2(min2(d, surplus_mw), min2(e - g, top - free));
      if (s.borrowed == 0 && x > 0 && x == h - free && x < d) room_lends++;
      if (s.borrowed > h - free && h >= free && x == s.borrowed && x < min2(
              d, min2(surplus_mw, e - g)
          )) begin
        loan_returns++;
      end
      if (s.borrowed > 0 && x > s.borrowed && x == h - free && x < d) loan_lends++;
      if (x > 0) begin
        free += x;
        p = min2(x, s.borrowed);
        s.borrowed -= p;
        s.lent += x - p;
        lend = 1'b1;
      end
    end else if (s.lent == 0 && wants && recall <= free) begin
      y = min2(d, min2(free - recall, int'(k.pool_max_borrow) - s.borrowed));
      if (y > 0) begin
        s.borrowed += y;
        free -= y;
        borrow = 1'b1;
      end
    end else if (s.lent > 0 && !wants && !short_now) begin
      recall -= min2(s.claim, recall);
      s.claim = 0;
      kept = (h > recall) ? h : recall;
      if (free > kept) begin
        w = min2(min2(d, s.lent), free - kept);
        s.lent -= w;
        free -= w;
        full_takes++;
      end else if (surplus) begin
        x = min2(min2(d, surplus_mw), min2(e - g, h - free));
        if (x > 0 && x == h - free && x < d) room_lends++;
        if (x > 0) begin
          s.lent += x;
          free += x;
          lend = 1'b1;
        end
      end
    end else if (s.lent > 0) begin
      if (!wants && g - e < s.lent) short_targets++;
      take_back(s, free, recall, d, wants ? s.lent : min2(s.lent, g - e), recalled);
    end
  endfunction

  function automatic int pick_amount();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return TOP;
      2: return int'($urandom_range(300));
      3: return TOP - int'($urandom_range(300));
      default: return int'($urandom_range(TOP));
    endcase
  endfunction

  // F below H by up to twice the loan, where a return meets both of its caps
  function automatic int pick_free(int loan);
    if (loan == 0 || $urandom_range(2) != 0) return pick_amount();
    return max2(TOP - int'(cfg.pool_step) - int'($urandom_range(2 * loan + 20)), 0);
  endfunction

  task automatic randomize_registers();
    int pwr;
    case ($urandom_range(
        6
    ))
      0: pwr = int'($urandom_range(400));
      1: pwr = 65535 - int'($urandom_range(9000));
      default: pwr = 1000 + int'($urandom_range(20000));
    endcase
    cfg.pwr_limit = MW_W'(pwr);
    cfg.pool_floor = MW_W'($urandom_range(pwr));
    cfg.pool_step =
        POOL_W'(($urandom_range(3) == 0) ? 1 + $urandom_range(TOP - 1) : 1 + $urandom_range(600));
    cfg.pool_margin = MW_W'($urandom_range(2000));
    cfg.pool_max_borrow =
        POOL_W'(($urandom_range(3) == 0) ? 1 + $urandom_range(100) : 1 + $urandom_range(TOP - 1));
  endtask

  task automatic randomize_measure(int e);
    if ($urandom_range(1) != 0) pool_if.meas_mw = MW_W'($urandom);
    else
      pool_if.meas_mw = MW_W'((e < 0) ? 0 : (e > 65535 ? 65535 : e + int'($urandom_range(
          800
      )) - 400 - int'(cfg.pool_margin)));
    pool_if.meas_valid = $urandom_range(7) != 0;
    pool_if.bound      = $urandom_range(2) != 0;
  endtask

  task automatic test_sweep();
    loan_t                 s;
    loan_t                 pending_s;
    int                    pending_at;
    int                    taken_at;
    int                    free;
    int                    recall;
    int                    epoch;
    int                    last_token;
    bit                    lend;
    bit                    borrow;
    bit                    recalled;
    bit                    drain;
    int                    e;
    int                    e_before;
    int                    visits;
    int                    lends;
    int                    borrows;
    int                    recalls;
    int                    drains;
    int                    sweep_end;
    token_t                taken;
    logic     [FLIT_W-1:0] flit;
    logic     [FLIT_W-1:0] arrived;
    bit                    in_register;
    outputs_t              snapshot;

    begin_test("visit sweep");
    cfg.pool_lease = 20'd100000;
    cfg.pool_round = 16'd1000;
    join_ring(0);
    s                = '{0, 0, 0};
    pending_at       = -1;
    taken_at         = -10;
    last_token       = cyc;
    in_register      = 1'b0;
    epoch            = 0;
    visits           = 0;
    capped_claims    = 0;
    claims_over_take = 0;
    targets_taken    = 0;
    short_targets    = 0;
    full_takes       = 0;
    band_visits      = 0;
    room_lends       = 0;
    loan_returns     = 0;
    loan_lends       = 0;
    lends            = 0;
    borrows          = 0;
    recalls          = 0;
    drains           = 0;
    e_before         = int'(cfg.pwr_limit);
    sweep_end        = cyc + SWEEP_CYCLES;

    repeat (SWEEP_CYCLES) begin
      snapshot = outputs();

      // Results of the visit, written at the end of its second cycle
      if (pending_at == cyc) s = pending_s;

      // Registers and measurements change now and then, also inside a visit.
      if ($urandom_range(15) == 0) randomize_registers();
      if ($urandom_range(7) == 0) randomize_measure(int'(cfg.pwr_limit) + s.borrowed - s.lent);
      if ($urandom_range(300) == 0) cfg.pool_enable = !cfg.pool_enable;

      // First visit cycle: the model reads state, registers and measurement of this cycle.
      if (taken_at == cyc - 1) begin
        free = int'(taken.free);
        recall = int'(taken.recall);
        pending_s = s;
        model_visit(pending_s, free, recall, cfg, int'(pool_if.meas_mw), pool_if.meas_valid,
                    pool_if.bound, lend, borrow, recalled);
        pending_at = cyc + 2;
        expect_flit(cyc + 2, token(int'(taken.epoch), free, recall));
        if (lend) expect_event(cyc + 1, EV_LEND);
        if (borrow) expect_event(cyc + 1, EV_BORROW);
        if (recalled) expect_event(cyc + 1, EV_RECALL);
        visits++;
        lends += int'(lend);
        borrows += int'(borrow);
        recalls += int'(recalled);
      end

      // Decision on the flit sent in the cycle before, from the state and registers of this cycle
      drain = !cfg.pool_enable && (s.borrowed > 0 || s.lent > 0);
      if (in_register) begin
        in_register = 1'b0;
        if (arrived[FLIT_W-1-:FLIT_TYPE_W] != FLIT_TOKEN) begin
          expect_flit(cyc + 3, arrived);
        end else if (cyc - taken_at <= 2) begin
          expect_event(cyc, EV_DROPPED);
        end else if (cfg.pool_enable || drain) begin
          taken    = arrived;
          taken_at = cyc;
          drains += int'(drain);
        end else begin
          expect_flit(cyc + 3, arrived);
        end
      end

      // A flit: mostly tokens, some arriving during a visit
      // The last cycles send none, because the model of a visit runs only inside the loop.
      if (cyc < sweep_end - 4 && ($urandom_range(3) == 0 || cyc - last_token > 60)) begin
        if ($urandom_range(19) == 0) begin
          flit = other(
              FLIT_TYPE_W'($urandom_range(
                  2
              ) == 0 ? 0 : ($urandom_range(
                  1
              ) != 0 ? 2 : 3)),
              int'($urandom)
          );
        end else begin
          if ($urandom_range(7) == 0) epoch = int'($urandom_range(15));
          flit = token(epoch, pick_free(s.borrowed), pick_amount());
          last_token = cyc;
        end
        send(flit);
        arrived     = flit;
        in_register = 1'b1;
      end

      // State of this cycle, and the loop limit from the cycle before
      e = int'(cfg.pwr_limit) + s.borrowed - s.lent;
      check_loan(s.borrowed, s.lent, min2(s.claim, TOP));
      check_limit(e, (e_before < 0) ? 0 : min2(e_before, 65535));
      checks++;
      if (outputs() !== snapshot) fail("an input of the cycle reached an output");
      e_before = e;
      tick();
    end
    $display("sweep: %0d visits, %0d lends, %0d borrows, %0d recalls, %0d in drain", visits, lends,
             borrows, recalls, drains);
    $display(
        "sweep: %0d capped claims, %0d claims over the take, %0d whole targets, %0d short targets",
        capped_claims, claims_over_take, targets_taken, short_targets);
    $display("sweep: %0d take-backs of a full token, %0d visits in the dead band, %0d lends to H",
             full_takes, band_visits, room_lends);
    $display("sweep: %0d returns of the whole loan above H, %0d returns lending up to H",
             loan_returns, loan_lends);
    if (lends < 100 || borrows < 100 || recalls < 100 || drains < 10 || capped_claims < 5 ||
        claims_over_take < 5 || targets_taken < 5 || short_targets < 5 || full_takes < 5 ||
        band_visits < 5 || room_lends < 5 || loan_returns < 5 || loan_lends < 5) begin
      fail("sweep reached too few visits of some kind");
    end
    end_test();
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc          = 0;
    errors       = 0;
    checks       = 0;
    rst_n        = 1'b0;
    ring_valid_i = 1'b0;
    ring_data_i  = '0;
    test_name    = "start";
    defaults();
    tick(2);

    test_rejoin_tokens();
    test_rejoin_timer();
    test_lender_visits();
    test_borrower_visits();
    test_take_back();
    test_recall_paid();
    test_drain();
    test_busy();
    test_master();
    test_master_rise();
    test_lease();
    test_limit();
    test_dead_band();
    test_keep_take();
    test_lend_room();
    test_expiry_loan();
    test_boundary();
    test_reset_visit();
    test_sweep();

    $display("seed=%0d cycles=%0d checks=%0d errors=%0d checker_failures=%0d", seed, cyc, checks,
             errors, u_dut.u_chk.failures);
    if (errors == 0 && u_dut.u_chk.failures == 0) begin
      $display("PASS: tb_pool seed %0d", seed);
      $finish;
    end else begin
      $display("FAIL: tb_pool seed %0d", seed);
      $fatal(1, "tb_pool failed");
    end
  end

endmodule
