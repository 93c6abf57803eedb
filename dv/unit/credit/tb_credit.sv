`include "tq_tb_idle.svh"

module tb_credit;
  import tq_pkg::*;
  import credit_ref_pkg::*;
  import tq_tb_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 200000;
  localparam int unsigned PHASE_CYCLES = 400;
  localparam longint WEIGHT_MAX = (longint'(1) << WEIGHT_W) - 1;
  localparam longint REFILL_MAX = (longint'(1) << EREFILL_W) - 1;
  localparam longint DEPTH_MAX = (longint'(1) << EDEPTH_W) - 1;
  localparam longint GUARD_LEVEL = SATURATED / 2;  // random phases stop short of saturation

  // DUT
  logic clk;
  logic rst_n;

  tq_cfg_if cfg_if ();
  tq_issue_if issue_if ();
  tq_ecredit_if ecredit_if ();

  tq_energy_credit dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_if    (cfg_if.unit),
      .issue_if  (issue_if.unit),
      .ecredit_if(ecredit_if.credit)
  );

  tq_tb_clock u_clock (.clk(clk));

  // TESTBENCH STATE
  credit_ref       model;
  stim_t           base;
  int unsigned     seed;
  longint unsigned cycle;
  int unsigned     random_cycles;
  int unsigned     mismatches;
  int unsigned     directed_checks;
  int unsigned     directed_errors;
  int unsigned     saturated_expected;

  // Random knobs of a phase
  int unsigned     pass_pct;
  int unsigned     held_pct;
  int unsigned     class_mix;
  int unsigned     refill_mode;
  int unsigned     force_mode;
  int unsigned     depth_mode;
  longint          phase_refill;

  // Cycles seen in each state of interest
  int unsigned     at_cap_hits;
  int unsigned     bank_hits;  // the credit at a cap that the refill set above the depth
  int unsigned     below_zero_hits;
  int unsigned     saturated_hits;
  int unsigned     closed_hits;
  int unsigned     rise_hits;  // in_force rising
  bit              last_in_force;
  int unsigned     cut_hits;  // a lowered depth cutting the credit
  int unsigned     full_held_hits;  // eight leave-outs of each kind in one cycle
  int unsigned     heavy_hits;  // four lanes of 0xFFFF in one cycle

  // DRIVE, SAMPLE AND COMPARE
  task automatic drive(input stim_t stim);
    rst_n = stim.rst_n;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        issue_t lane;
        lane = issue_t'({$urandom, $urandom});
        lane.valid = stim.valid[s][l];
        lane.cls = stim.cls[s][l];
        issue_if.lane[s][l] = lane;
      end
    end
    issue_if.credit_out     = stim.credit_out;
    issue_if.other_out      = stim.other_out;
    ecredit_if.in_force     = stim.in_force;
    ecredit_if.refill       = EREFILL_W'(stim.refill);
    cfg_if.cfg.credit_depth = EDEPTH_W'(stim.depth);
    cfg_if.cfg.ew_act       = WEIGHT_W'(stim.ew_act);
    cfg_if.cfg.ew_rd        = WEIGHT_W'(stim.ew_rd);
    cfg_if.cfg.ew_wr        = WEIGHT_W'(stim.ew_wr);
    cfg_if.cfg.ew_ref_ab    = WEIGHT_W'(stim.ew_ref_ab);
    cfg_if.cfg.ew_ref_sb    = WEIGHT_W'(stim.ew_ref_sb);
  endtask

  function automatic void mismatch(string field, longint expected, longint got);
    if (report(mismatches))
      $display(
          "MISMATCH seed=%0d cycle=%0d %s expected %0d seen %0d", seed, cycle, field, expected, got
      );
  endfunction

  function automatic void compare();
    if ($isunknown(ecredit_if.level) || longint'(ecredit_if.level) != model.level)
      mismatch("level", model.level, longint'(ecredit_if.level));
    if ($isunknown(ecredit_if.permit) || ecredit_if.permit != model.permit)
      mismatch("permit", longint'(model.permit), longint'(ecredit_if.permit));
    if ($isunknown(ecredit_if.credit_held) || int'(ecredit_if.credit_held) != model.credit_held)
      mismatch("credit_held", longint'(model.credit_held), longint'(ecredit_if.credit_held));
  endfunction

  function automatic void cover_cycle(const ref stim_t stim);
    longint energy;
    if (!stim.rst_n) return;
    energy = credit_ref::energy(stim, 0) + credit_ref::energy(stim, 1);
    if (model.level == SATURATED) saturated_hits++;
    if (model.level < 0) below_zero_hits++;
    if (model.level > 0 && model.level == credit_ref::cap(stim)) begin
      at_cap_hits++;
      if (model.level > 16 * stim.depth) bank_hits++;
    end
    if (!model.permit) closed_hits++;
    if (energy == 4 * WEIGHT_MAX) heavy_hits++;
    if ($countones(
            stim.credit_out
        ) == NUM_SUBCH * NUM_CAND && $countones(
            stim.other_out
        ) == NUM_SUBCH * NUM_CAND)
      full_held_hits++;
    if (!last_in_force && stim.in_force) rise_hits++;
    if (stim.in_force && model.level > credit_ref::cap(stim)) cut_hits++;
  endfunction

  // One cycle: drive after the rising edge, compare in the middle, advance the model at the edge
  task automatic run_cycle(input stim_t stim);
    drive(stim);
    @(negedge clk);
    compare();
    if (stim.rst_n && model.level == SATURATED) saturated_expected++;
    cover_cycle(stim);
    last_in_force = stim.rst_n && stim.in_force;
    model.advance(stim);
    @(posedge clk);
    #1;
    cycle++;
  endtask

  function automatic stim_t quiet_stim();
    stim_t stim;
    stim = base;
    stim.valid = '0;
    stim.credit_out = '0;
    stim.other_out = '0;
    foreach (stim.cls[s, l]) stim.cls[s][l] = CLS_NONE;
    return stim;
  endfunction

  // DIRECTED: A SHORT SEQUENCE WORKED BY HAND
  // The expected values are written out from the update equation, not taken from the model.
  function automatic void expect_seen(string tag, longint level, bit permit, int credit_held);
    directed_checks++;
    if (longint'(ecredit_if.level) != level || ecredit_if.permit != permit ||
        int'(ecredit_if.credit_held) != credit_held) begin
      if (report(directed_errors))
        $display(
            "DIRECTED %s seed=%0d cycle=%0d level %0d permit %0b held %0d, expected %0d %0b %0d",
            tag,
            seed,
            cycle,
            ecredit_if.level,
            ecredit_if.permit,
            ecredit_if.credit_held,
            level,
            permit,
            credit_held
        );
    end
  endfunction

  task automatic directed_cycle(input stim_t stim, input string tag, input longint level,
                                input bit permit, input int credit_held = 0);
    drive(stim);
    @(negedge clk);
    expect_seen(tag, level, permit, credit_held);
    compare();
    model.advance(stim);
    @(posedge clk);
    #1;
    cycle++;
  endtask

  function automatic void clear_passes(ref stim_t stim);
    stim.valid = '0;
    stim.credit_out = '0;
    stim.other_out = '0;
    foreach (stim.cls[s, l]) stim.cls[s][l] = CLS_NONE;
  endfunction

  task automatic test_by_hand();
    stim_t stim;
    stim = quiet_stim();
    stim.rst_n = 1'b0;
    stim.in_force = 1'b0;
    stim.refill = 0;
    stim.depth = 1;
    stim.ew_act = 20;
    stim.ew_rd = 3;
    stim.ew_wr = 5;
    stim.ew_ref_ab = 7;
    stim.ew_ref_sb = 2;
    run_cycle(stim);
    run_cycle(stim);

    // Reset values, then the permit opens while the credit is not in force
    stim.rst_n = 1'b1;
    directed_cycle(stim, "first cycle", 0, 0);
    stim.in_force = 1'b1;
    stim.refill   = 100;
    directed_cycle(stim, "not in force", 0, 1);

    // Refill 100 against a depth of 16 and a bank of 25,600, then an activate that enters one
    // cycle late
    stim.valid[0][0] = 1'b1;
    stim.cls[0][0]   = CLS_ACT;
    stim.valid[1][1] = 1'b1;
    stim.cls[1][1]   = CLS_PRE_PB;
    stim.credit_out  = 8'b1000_0101;
    stim.other_out   = 8'b0001_0100;
    directed_cycle(stim, "banking", 100, 1);
    clear_passes(stim);
    directed_cycle(stim, "charge not yet in", 200, 1, 2);
    directed_cycle(stim, "charged", 200 + 100 - 320, 0);
    directed_cycle(stim, "refilled", 80, 1);

    // Two subchannels of weighted passes, refresh included, and the valid mask
    stim.valid = 4'b1111;
    stim.cls[0][0] = CLS_RD;
    stim.cls[0][1] = CLS_WR;
    stim.cls[1][0] = CLS_REF_AB;
    stim.cls[1][1] = CLS_REF_SB;
    stim.depth = 100;
    directed_cycle(stim, "four lanes", 180, 1);
    clear_passes(stim);
    stim.refill = 1;
    stim.cls[0][0] = CLS_REF_AB;
    directed_cycle(stim, "charge of four lanes pending", 280, 1);
    directed_cycle(stim, "four lanes charged", 280 + 1 - 16 * (3 + 5 + 7 + 2), 1);

    // A large refill raises the cap, a small one brings the credit down to the depth of 1600, a
    // lowered depth leaves the bank of 1024 as the cap, and leaving force
    stim.refill = 2000;
    directed_cycle(stim, "under the depth", 10, 1);
    stim.refill = 4;
    directed_cycle(stim, "above the depth under the bank", 2010, 1);
    directed_cycle(stim, "cut to the depth", 1600, 1);
    stim.depth = 1;
    directed_cycle(stim, "at the depth", 1600, 1);
    stim.in_force = 1'b0;
    directed_cycle(stim, "cut to the bank", 1024, 1);
    stim.in_force = 1'b1;
    stim.refill = 0;
    directed_cycle(stim, "left force", 0, 1);
    directed_cycle(stim, "in force at zero", 0, 1);
  endtask

  // DIRECTED: SATURATION
  // Heavy passes with no refill drive the credit to its limit, where the bound checker must flag
  // it in every cycle.
  task automatic test_saturation();
    stim_t stim;
    int    held;
    stim = quiet_stim();
    stim.in_force = 1'b1;
    stim.refill = 0;
    stim.depth = DEPTH_MAX;
    stim.ew_act = WEIGHT_MAX;
    stim.valid = '1;
    foreach (stim.cls[s, l]) stim.cls[s][l] = CLS_ACT;
    held = 0;
    for (int i = 0; i < 80 && held < 5; i++) begin
      if (model.level == SATURATED) held++;
      run_cycle(stim);
    end
    directed_checks++;
    if (held != 5) begin
      directed_errors++;
      $display("DIRECTED saturation seed=%0d never held at the limit", seed);
    end
    stim.in_force = 1'b0;
    stim.valid = '0;
    run_cycle(stim);
    run_cycle(stim);
  endtask

  // RANDOM TRAFFIC
  function automatic cmd_class_e random_class();
    int unsigned pick;
    case (class_mix)
      0: return cmd_class_e'($urandom_range(15));
      1: begin
        pick = $urandom_range(2);
        return (pick == 0) ? CLS_ACT : (pick == 1) ? CLS_RD : CLS_WR;
      end
      default: begin
        pick = $urandom_range(3);
        return (pick == 0) ? CLS_REF_AB : (pick == 1) ? CLS_REF_SB : (pick == 2) ? CLS_ACT :
            CLS_PRE_AB;
      end
    endcase
  endfunction

  function automatic longint random_weight(int unsigned mode);
    case (mode)
      0:       return longint'($urandom_range(15));
      1:       return WEIGHT_MAX;
      default: return longint'($urandom_range(int'(WEIGHT_MAX)));
    endcase
  endfunction

  function automatic void new_phase();
    int unsigned weight_mode;
    pass_pct    = 25 * $urandom_range(4);
    held_pct    = 50 * $urandom_range(2);
    class_mix   = $urandom_range(2);
    refill_mode = $urandom_range(4);
    force_mode  = $urandom_range(3);
    depth_mode  = $urandom_range(3);
    weight_mode = $urandom_range(3);
    if (weight_mode == 3) begin
      base.ew_act    = 2000;
      base.ew_rd     = 1200;
      base.ew_wr     = 1400;
      base.ew_ref_ab = 40000;
      base.ew_ref_sb = 6000;
    end else begin
      base.ew_act    = random_weight(weight_mode);
      base.ew_rd     = random_weight(weight_mode);
      base.ew_wr     = random_weight(weight_mode);
      base.ew_ref_ab = random_weight(weight_mode);
      base.ew_ref_sb = random_weight(weight_mode);
    end
    case (depth_mode)
      0:       base.depth = 16384;
      1:       base.depth = longint'($urandom_range(4));
      2:       base.depth = DEPTH_MAX;
      default: base.depth = longint'($urandom_range(int'(DEPTH_MAX)));
    endcase
    // Refill near the mean charge of the phase, so the credit crosses zero often
    phase_refill = 16 * longint'(pass_pct) * 4 * (base.ew_act + base.ew_rd + base.ew_wr) / 300;
    case (force_mode)
      0: base.in_force = 1'b1;
      1: base.in_force = 1'b0;
      default: base.in_force = 1'($urandom_range(1));
    endcase
  endfunction

  function automatic stim_t random_stim();
    stim_t stim;
    stim = quiet_stim();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        stim.valid[s][l] = $urandom_range(99) < pass_pct;
        stim.cls[s][l]   = random_class();
      end
      for (int c = 0; c < NUM_CAND; c++) begin
        stim.credit_out[s][c] = $urandom_range(99) < pass_pct;
        stim.other_out[s][c]  = $urandom_range(99) < held_pct;
      end
    end
    case (refill_mode)
      0: stim.refill = 0;
      1: stim.refill = longint'($urandom_range(1000));
      2: stim.refill = phase_refill + longint'($urandom_range(64)) - 32;
      3: stim.refill = longint'($urandom_range(int'(REFILL_MAX)));
      default: stim.refill = REFILL_MAX;
    endcase
    if (stim.refill < 0) stim.refill = 0;
    if (stim.refill > REFILL_MAX) stim.refill = REFILL_MAX;
    if (force_mode == 2 && $urandom_range(99) < 2) base.in_force = !base.in_force;
    if (force_mode == 3 && $urandom_range(99) < 30) base.in_force = !base.in_force;
    stim.in_force = base.in_force;
    if (depth_mode == 3 && $urandom_range(99) < 5)
      stim.depth = longint'($urandom_range(int'(DEPTH_MAX)));
    base.depth = stim.depth;
    // Random phases stay clear of the saturation value, which test_saturation covers
    if (model.level < GUARD_LEVEL) stim.in_force = 1'b0;
    return stim;
  endfunction

  task automatic test_random(int unsigned cycles);
    int unsigned low_left;
    low_left = 0;
    for (int unsigned i = 0; i < cycles; i++) begin
      stim_t stim;
      if (i % PHASE_CYCLES == 0) new_phase();
      stim = random_stim();
      if (low_left == 0 && $urandom_range(4999) == 0) low_left = 1 + $urandom_range(3);
      if (low_left != 0) begin
        stim.rst_n = 1'b0;
        low_left--;
      end
      run_cycle(stim);
    end
  endtask

  // SUMMARY
  function automatic int unsigned missing_coverage();
    int unsigned missing;
    missing = 0;
    if (at_cap_hits == 0 || bank_hits == 0 || below_zero_hits == 0 || saturated_hits == 0 || closed_hits == 0 ||
        rise_hits == 0 || cut_hits == 0 || full_held_hits == 0 || heavy_hits == 0) begin
      $display(
          "COVERAGE seed=%0d cap %0d below %0d saturated %0d closed %0d rise %0d cut %0d held %0d heavy %0d",
          seed, at_cap_hits, below_zero_hits, saturated_hits, closed_hits, rise_hits, cut_hits,
          full_held_hits, heavy_hits);
      missing++;
    end
    return missing;
  endfunction

  initial begin
    int unsigned chk_failures;
    int unsigned chk_saturations;
    int unsigned missing;
    bit          pass;
    seed = seed_from_args();
    random_cycles = count_from_args("cycles", RANDOM_CYCLES);
    model = new;
    cycle = 0;
    mismatches = 0;
    directed_checks = 0;
    directed_errors = 0;
    saturated_expected = 0;
    at_cap_hits = 0;
    bank_hits = 0;
    below_zero_hits = 0;
    saturated_hits = 0;
    closed_hits = 0;
    rise_hits = 0;
    cut_hits = 0;
    full_held_hits = 0;
    heavy_hits = 0;
    last_in_force = 1'b0;
    `TQ_TB_IDLE_CFG(cfg_if)
    `TQ_TB_IDLE_ISSUE(issue_if)
    base.rst_n = 1'b1;
    base.valid = '0;
    base.credit_out = '0;
    base.other_out = '0;
    foreach (base.cls[s, l]) base.cls[s][l] = CLS_NONE;
    base.in_force = 1'b0;
    base.refill = 0;
    base.depth = 16384;
    base.ew_act = 2000;
    base.ew_rd = 1200;
    base.ew_wr = 1400;
    base.ew_ref_ab = 40000;
    base.ew_ref_sb = 6000;

    @(posedge clk);
    #1;
    test_by_hand();
    test_saturation();
    test_random(random_cycles);
    base.in_force = 1'b0;
    repeat (4) run_cycle(quiet_stim());

    chk_failures = dut.u_energy_credit_chk.failures;
    chk_saturations = dut.u_energy_credit_chk.saturations;
    missing = missing_coverage();
    pass = mismatches == 0 && directed_errors == 0 && directed_checks > 0 && missing == 0 &&
           chk_saturations == saturated_expected && chk_failures == 0;
    $display(
        "tb_credit seed=%0d cycles=%0d mismatches=%0d directed_errors=%0d/%0d checker_failures=%0d saturations=%0d (expected %0d) below_zero=%0d closed=%0d coverage_holes=%0d %s",
        seed, cycle, mismatches, directed_errors, directed_checks, chk_failures, chk_saturations,
        saturated_expected, below_zero_hits, closed_hits, missing, pass ? "PASS" : "FAIL");
    end_run(pass, "tb_credit");
  end

endmodule
