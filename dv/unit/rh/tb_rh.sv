`include "tq_tb_idle.svh"

module tb_rh;
  import tq_pkg::*;
  import rh_ref_pkg::*;
  import tq_tb_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 200000;
  localparam int unsigned PHASE_CYCLES = 1500;
  localparam int MEASURE = 512;  // longest interval the testbench measures
  localparam int GAP_MAX = (1 << RH_GAP_W) - 1;
  localparam int BURST_MAX = (1 << RH_BURST_W) - 1;
  localparam int HOT_MAX = 95;  // RAAMMT reset value less one

  // DUT
  logic clk;
  logic rst_n;

  tq_cfg_if cfg_if ();
  tq_issue_if issue_if ();
  tq_rh_if rh_if ();

  tq_rh_steer dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_if  (cfg_if.unit),
      .issue_if(issue_if.unit),
      .rh_if   (rh_if.steer)
  );

  // A second copy of the checker looks back over a longer history than the bound one
  tq_rh_steer_chk #(
      .HISTORY(256)
  ) u_long_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .mode_req  (cfg_if.cfg.mode[MODE_RH_STEER]),
      .hot_req   (cfg_if.cfg.rh_hot),
      .gap_req   (cfg_if.cfg.rh_gap),
      .burst     (cfg_if.cfg.rh_burst),
      .bucket_end(cfg_if.bucket_end),
      .hot_pass  (issue_if.hot_pass),
      .tokens    (dut.tokens_q),
      .count     (dut.count_q),
      .permit    (rh_if.permit),
      .hot_level (rh_if.hot_level),
      .in_force  (rh_if.in_force),
      .gap       (rh_if.gap),
      .dropped   (rh_if.dropped)
  );

  tq_tb_clock u_clock (.clk(clk));

  // TESTBENCH STATE
  rh_ref           model;
  stim_t           base;
  int unsigned     seed;
  longint unsigned cycle;
  int unsigned     random_cycles;
  int unsigned     mismatches;
  int unsigned     directed_checks;
  int unsigned     directed_errors;

  // Knobs of a random phase
  int unsigned     traffic;  // 0 sparse, 1 dense, 2 greedy, 3 greedy with forced passes
  int unsigned     pass_pct;
  int unsigned     bucket_len;
  bit              bucket_random;
  bit              commit_anywhere;  // settings change in any cycle, not only after a bucket end
  int unsigned     commit_pct;
  int unsigned     gap_range;
  int unsigned     burst_range;
  int unsigned     bucket_age;

  // Events seen
  int unsigned     resets;
  int unsigned     commits;
  int unsigned     entries;
  int unsigned     releases;
  int unsigned     hot_releases;  // a raised RH_HOT applied after the ramp
  int unsigned     halvings;
  int unsigned     drops;
  int unsigned     clamps;
  int unsigned     closed;
  int unsigned     refills_at_one;

  // BOUND MEASUREMENT
  // Every interval that ends with a counted charge and holds at most MEASURE cycles in force is
  // held against RH_BURST + ceil((t - 1) / G), with the smallest G of the interval and the
  // largest RH_BURST of the interval and the cycle before it.
  int              ring_head;
  bit              ring_valid[MEASURE];
  int              ring_gap[MEASURE];
  int              ring_burst[MEASURE];
  bit              ring_pass[NUM_SUBCH][NUM_RANKS][MEASURE];
  longint unsigned intervals;
  longint unsigned tight;  // intervals at the bound
  int unsigned     over;
  int              least_slack;
  int              longest_tight;

  function automatic void measure_bound(const ref stim_t stim);
    int head;
    head = ring_head;
    ring_valid[head] = stim.rst_n && rh_if.in_force;
    ring_gap[head]   = int'(rh_if.gap);
    ring_burst[head] = stim.burst;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        ring_pass[s][r][head] = ring_valid[head] && stim.hot_pass[s][r] && rh_if.permit[s][r];
      end
    end
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        int passes;
        int gap_min;
        int burst_max;
        if (!ring_pass[s][r][head]) continue;
        passes = 0;
        gap_min = GAP_MAX;
        burst_max = 0;
        for (int k = 0; k < MEASURE - 1; k++) begin
          int at;
          int previous;
          int bound;
          at = (head - k + MEASURE) % MEASURE;
          previous = (at - 1 + MEASURE) % MEASURE;
          if (!ring_valid[at]) break;
          passes += int'(ring_pass[s][r][at]);
          if (ring_gap[at] < gap_min) gap_min = ring_gap[at];
          if (ring_burst[at] > burst_max) burst_max = ring_burst[at];
          if (ring_burst[previous] > burst_max) burst_max = ring_burst[previous];
          if (!ring_pass[s][r][at]) continue;
          bound = burst_max + (k + gap_min - 1) / gap_min;
          intervals++;
          if (bound - passes < least_slack) least_slack = bound - passes;
          if (passes == bound) begin
            tight++;
            if (k + 1 > longest_tight) longest_tight = k + 1;
          end
          if (passes > bound) begin
            if (report(over))
              $display("BOUND seed=%0d cycle=%0d rank %0d.%0d: %0d passes in %0d cycles, bound %0d",
                       seed, cycle, s, r, passes, k + 1, bound);
          end
        end
      end
    end
    ring_head = (head + 1) % MEASURE;
  endfunction

  // DRIVE, SAMPLE AND COMPARE
  task automatic drive(input stim_t stim);
    rst_n = stim.rst_n;
    cfg_if.cfg.mode[MODE_RH_STEER] = stim.mode;
    cfg_if.cfg.rh_hot = RAA_W'(stim.hot);
    cfg_if.cfg.rh_gap = RH_GAP_W'(stim.gap);
    cfg_if.cfg.rh_burst = RH_BURST_W'(stim.burst);
    cfg_if.bucket_end = stim.bucket_end;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) issue_if.hot_pass[s][r] = stim.hot_pass[s][r];
    end
  endtask

  function automatic void mismatch(string field, int s, int r, longint expected, longint got);
    if (report(mismatches))
      $display("MISMATCH seed=%0d cycle=%0d %s rank %0d.%0d expected %0d seen %0d", seed, cycle,
               field, s, r, expected, got);
  endfunction

  function automatic void compare();
    if ($isunknown(rh_if.in_force) || rh_if.in_force != model.m)
      mismatch("in_force", 0, 0, model.m, rh_if.in_force);
    if ($isunknown(rh_if.hot_level) || int'(rh_if.hot_level) != model.h)
      mismatch("hot_level", 0, 0, model.h, rh_if.hot_level);
    if ($isunknown(rh_if.gap) || int'(rh_if.gap) != model.g)
      mismatch("gap", 0, 0, model.g, rh_if.gap);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if ($isunknown(rh_if.permit[s][r]) || rh_if.permit[s][r] != model.permit[s][r])
          mismatch("permit", s, r, model.permit[s][r], rh_if.permit[s][r]);
        if ($isunknown(rh_if.dropped[s][r]) || rh_if.dropped[s][r] != model.dropped[s][r])
          mismatch("dropped", s, r, model.dropped[s][r], rh_if.dropped[s][r]);
      end
    end
  endfunction

  function automatic void count_events(const ref stim_t stim);
    if (!stim.rst_n) return;
    if (model.released) releases++;
    if (model.halved) halvings++;
    if (model.clamped) clamps++;
    drops += model.drops;
    if (model.refilled && model.g == 1 && model.m) refills_at_one++;
  endfunction

  // One cycle: drive after the rising edge, compare in the middle, advance the model at the edge
  task automatic run_cycle(input stim_t stim);
    bit was_m;
    int was_h;
    drive(stim);
    @(negedge clk);
    compare();
    measure_bound(stim);
    if (stim.rst_n && rh_if.in_force && rh_if.permit != '1) closed++;
    was_m = model.m;
    was_h = model.h;
    model.advance(stim);
    count_events(stim);
    if (stim.rst_n && !was_m && model.m) entries++;
    if (stim.rst_n && was_m && model.m && model.h > was_h) hot_releases++;
    @(posedge clk);
    #1;
    cycle++;
  endtask

  function automatic stim_t quiet(input stim_t from);
    stim_t stim;
    stim = from;
    stim.rst_n = 1'b1;
    stim.bucket_end = 1'b0;
    foreach (stim.hot_pass[s, r]) stim.hot_pass[s][r] = 1'b0;
    return stim;
  endfunction

  // DIRECTED: A SEQUENCE WORKED BY HAND
  // Expected values follow the rules of the specification step by step, not the model. A value
  // of -1 is not checked. permit and dropped are those of rank 0.0.
  function automatic void expect_seen(string tag, int m, int h, int g, int permit, int dropped);
    bit wrong;
    directed_checks++;
    wrong = (m >= 0 && int'(rh_if.in_force) != m) || (h >= 0 && int'(rh_if.hot_level) != h) ||
        (g >= 0 && int'(rh_if.gap) != g) || (permit >= 0 && int'(rh_if.permit[0][0]) != permit) ||
        (dropped >= 0 && int'(rh_if.dropped[0][0]) != dropped);
    if (wrong) begin
      if (report(directed_errors))
        $display("DIRECTED %s seed=%0d cycle=%0d M %0b H %0d G %0d permit %0b dropped %0b", tag,
                 seed, cycle, rh_if.in_force, rh_if.hot_level, rh_if.gap, rh_if.permit[0][0],
                 rh_if.dropped[0][0]);
    end
  endfunction

  task automatic step(input stim_t stim, input string tag, input int m, input int h, input int g,
                      input int permit, input int dropped);
    drive(stim);
    @(negedge clk);
    expect_seen(tag, m, h, g, permit, dropped);
    compare();
    model.advance(stim);
    @(posedge clk);
    #1;
    cycle++;
  endtask

  task automatic test_by_hand();
    stim_t stim;
    stim = quiet(base);
    stim.mode = 1'b0;
    stim.hot = 64;
    stim.gap = 64;
    stim.burst = 4;
    stim.rst_n = 1'b0;
    run_cycle(stim);
    run_cycle(stim);
    stim.rst_n = 1'b1;

    // Entry applies at once, and the bucket starts empty with a floor of -2
    stim.mode = 1'b1;
    stim.hot = 40;
    stim.gap = 3;
    stim.burst = 2;
    step(stim, "reset values", 0, 64, 64, 1, 0);
    step(stim, "entered", 1, 40, 3, 0, 0);
    step(stim, "no refill yet", 1, 40, 3, 0, 0);
    stim.hot_pass[0][0] = 1'b1;
    step(stim, "first refill", 1, 40, 3, 1, 0);
    step(stim, "token spent", 1, 40, 3, 0, 0);
    step(stim, "debt of one", 1, 40, 3, 0, 0);
    step(stim, "refill and charge", 1, 40, 3, 0, 0);
    step(stim, "at the floor", 1, 40, 3, 0, 0);
    stim.hot_pass[0][0] = 1'b0;
    step(stim, "dropped below the floor", 1, 40, 3, 0, 1);
    step(stim, "refilled to -1", 1, 40, 3, 0, 0);
    step(stim, "waiting", 1, 40, 3, 0, 0);
    step(stim, "waiting for a refill", 1, 40, 3, 0, 0);
    step(stim, "refilled to 0", 1, 40, 3, 0, 0);
    step(stim, "empty", 1, 40, 3, 0, 0);
    step(stim, "still empty", 1, 40, 3, 0, 0);

    // A shorter gap waits for a bucket end, then a smaller RH_BURST clamps the bucket
    stim.gap = 1;
    stim.bucket_end = 1'b1;
    step(stim, "refilled to 1, gap halves", 1, 40, 3, 1, 0);
    stim.bucket_end = 1'b0;
    step(stim, "gap of one", 1, 40, 1, 1, 0);
    stim.burst = 1;
    step(stim, "clamped to one", 1, 40, 1, 1, 0);
    stim.hot_pass[0][0] = 1'b1;
    step(stim, "charge and refill", 1, 40, 1, 1, 0);
    step(stim, "charge and refill again", 1, 40, 1, 1, 0);
    stim.hot_pass[0][0] = 1'b0;

    // Leaving the mode from a gap of one completes at once
    stim.mode = 1'b0;
    step(stim, "release from a gap of one", 1, 40, 1, 1, 0);
    stim.mode = 1'b1;
    stim.hot = 50;
    stim.gap = 8;
    step(stim, "out of force", 0, 40, 1, 1, 0);

    // A raised RH_HOT halves the gap per bucket end, then applies
    stim.hot = 60;
    step(stim, "entered again", 1, 50, 8, 1, 0);
    stim.bucket_end = 1'b1;
    step(stim, "hot raise pending", 1, 50, 8, 1, 0);
    step(stim, "halved to 4", 1, 50, 4, 1, 0);
    stim.bucket_end = 1'b0;
    step(stim, "halved to 2", 1, 50, 2, 1, 0);
    stim.bucket_end = 1'b1;
    step(stim, "held without a bucket end", 1, 50, 2, 1, 0);
    stim.bucket_end = 1'b0;
    step(stim, "halved to 1", 1, 50, 1, 1, 0);
    step(stim, "hot raise applied", 1, 60, 1, 1, 0);

    // A lower RH_HOT and a longer RH_GAP apply at once
    stim.hot = 30;
    stim.gap = 20;
    step(stim, "gap back to RH_GAP", 1, 60, 8, 1, 0);
    step(stim, "tightened", 1, 30, 20, 1, 0);
  endtask

  // RANDOM TRAFFIC AND SETTINGS
  function automatic int random_gap();
    case (gap_range)
      0: return 1 + $urandom_range(3);
      1: return 1 + $urandom_range(31);
      2: return 1 + $urandom_range(255);
      default: return ($urandom_range(9) == 0) ? 1 + $urandom_range(GAP_MAX - 1) : 1 + $urandom_range(63);
    endcase
  endfunction

  function automatic int random_burst();
    case (burst_range)
      0: return 1;
      1: return 1 + $urandom_range(3);
      2: return 1 + $urandom_range(15);
      default: return ($urandom_range(3) == 0) ? BURST_MAX - $urandom_range(3) : 1 + $urandom_range(BURST_MAX - 1);
    endcase
  endfunction

  function automatic void new_phase();
    traffic         = $urandom_range(3);
    pass_pct        = 5 + $urandom_range(90);
    bucket_len      = 1 + $urandom_range(($urandom_range(1) == 0) ? 8 : 64);
    bucket_random   = $urandom_range(3) == 0;
    commit_anywhere = $urandom_range(4) == 0;
    commit_pct      = $urandom_range(1) == 0 ? 10 : 50;
    gap_range       = $urandom_range(3);
    burst_range     = $urandom_range(3);
  endfunction

  // One register change of a commit: mode, RH_HOT, RH_GAP or RH_BURST, up or down
  function automatic void change_settings();
    commits++;
    case ($urandom_range(5))
      0: base.mode = !base.mode;
      1: base.hot = 1 + $urandom_range(HOT_MAX - 1);
      2: base.gap = random_gap();
      3: base.burst = random_burst();
      4: begin
        base.hot = ($urandom_range(1) == 0 && base.hot < HOT_MAX) ? base.hot + 1 : base.hot;
        base.gap = ($urandom_range(1) == 0) ? base.gap * 2 : (base.gap + 1) / 2;
        if (base.gap > GAP_MAX) base.gap = GAP_MAX;
      end
      default: begin
        base.mode  = $urandom_range(3) != 0;
        base.hot   = 1 + $urandom_range(HOT_MAX - 1);
        base.gap   = random_gap();
        base.burst = random_burst();
      end
    endcase
  endfunction

  bit last_bucket_end;

  function automatic stim_t random_stim();
    stim_t stim;

    // Commits land in the cycle after a bucket end, or anywhere in some phases
    if ((last_bucket_end || commit_anywhere) && $urandom_range(99) < commit_pct) change_settings();
    stim = quiet(base);

    if (bucket_random) stim.bucket_end = $urandom_range(bucket_len - 1) == 0;
    else stim.bucket_end = bucket_age + 1 >= bucket_len;
    bucket_age = stim.bucket_end ? 0 : bucket_age + 1;
    last_bucket_end = stim.bucket_end;

    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        case (traffic)
          0: stim.hot_pass[s][r] = $urandom_range(99) < pass_pct / 8;
          1: stim.hot_pass[s][r] = $urandom_range(99) < pass_pct;
          2: stim.hot_pass[s][r] = rh_if.permit[s][r] && $urandom_range(99) < 95;
          default:
          stim.hot_pass[s][r] = rh_if.permit[s][r] || $urandom_range(99) < pass_pct / 4;
        endcase
      end
    end
    return stim;
  endfunction

  task automatic test_random(int unsigned cycles);
    int unsigned low_left;
    low_left = 0;
    last_bucket_end = 1'b0;
    bucket_age = 0;
    for (int unsigned i = 0; i < cycles; i++) begin
      stim_t stim;
      if (i % PHASE_CYCLES == 0) new_phase();
      stim = random_stim();
      if (low_left == 0 && $urandom_range(9999) == 0) begin
        low_left = 1 + $urandom_range(2);
        resets++;
      end
      if (low_left != 0) begin
        stim.rst_n = 1'b0;
        low_left--;
      end
      run_cycle(stim);
    end
  endtask

  // SUMMARY
  function automatic int unsigned missing_coverage();
    if (entries == 0 || releases == 0 || hot_releases == 0 || halvings == 0 || drops == 0 ||
        clamps == 0 || closed == 0 || refills_at_one == 0 || tight == 0 || resets == 0) begin
      $display(
          "COVERAGE seed=%0d entries %0d releases %0d hot %0d halvings %0d drops %0d clamps %0d closed %0d refills_at_one %0d tight %0d resets %0d",
          seed, entries, releases, hot_releases, halvings, drops, clamps, closed, refills_at_one,
          tight, resets);
      return 1;
    end
    return 0;
  endfunction

  initial begin
    int unsigned chk_failures;
    int unsigned missing;
    bit          pass;
    seed = seed_from_args();
    random_cycles = count_from_args("cycles", RANDOM_CYCLES);
    model = new;
    cycle = 0;
    mismatches = 0;
    directed_checks = 0;
    directed_errors = 0;
    resets = 0;
    commits = 0;
    entries = 0;
    releases = 0;
    hot_releases = 0;
    halvings = 0;
    drops = 0;
    clamps = 0;
    closed = 0;
    refills_at_one = 0;
    ring_head = 0;
    intervals = 0;
    tight = 0;
    over = 0;
    least_slack = BURST_MAX + GAP_MAX;
    longest_tight = 0;
    foreach (ring_valid[k]) begin
      ring_valid[k] = 1'b0;
      ring_gap[k]   = GAP_MAX;
      ring_burst[k] = 0;
    end
    foreach (ring_pass[s, r, k]) ring_pass[s][r][k] = 1'b0;

    `TQ_TB_IDLE_CFG(cfg_if)
    `TQ_TB_IDLE_ISSUE(issue_if)
    base.rst_n = 1'b1;
    base.mode = 1'b0;
    base.hot = 64;
    base.gap = 64;
    base.burst = 4;
    base.bucket_end = 1'b0;
    foreach (base.hot_pass[s, r]) base.hot_pass[s][r] = 1'b0;

    @(posedge clk);
    #1;
    test_by_hand();
    test_random(random_cycles);
    repeat (4) run_cycle(quiet(base));

    chk_failures = dut.u_rh_steer_chk.failures + u_long_chk.failures + dut.u_formal_props_rh.failures;
    missing = missing_coverage();
    pass = mismatches == 0 && directed_errors == 0 && directed_checks > 0 && over == 0 &&
           intervals > 0 && chk_failures == 0 && missing == 0;
    $display(
        "tb_rh seed=%0d cycles=%0d mismatches=%0d directed_errors=%0d/%0d checker_failures=%0d intervals=%0d tight=%0d longest_tight=%0d least_slack=%0d over=%0d commits=%0d resets=%0d releases=%0d halvings=%0d drops=%0d coverage_holes=%0d %s",
        seed, cycle, mismatches, directed_errors, directed_checks, chk_failures, intervals, tight,
        longest_tight, least_slack, over, commits, resets, releases, halvings, drops, missing,
        pass ? "PASS" : "FAIL");
    end_run(pass, "tb_rh");
  end

endmodule
