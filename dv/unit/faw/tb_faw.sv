// Unit testbench of tq_faw_track, driving the issue bus directly against faw_ref_pkg.
`include "tq_tb_idle.svh"

module tb_faw;
  import tq_pkg::*;
  import faw_ref_pkg::*;
  import tq_tb_pkg::*;

  localparam int IDLE_GAP = 100_000;
  localparam int RANDOM_CYCLES = 40_000;
  localparam int SETTLE_CYCLES = 40;  // longer than any distance
  localparam int FAIL_LIMIT = 200;

  logic clk;
  logic rst_n;

  tq_cfg_if cfg_if ();
  tq_issue_if issue_if ();
  tq_faw_if faw_if ();

  tq_faw_track u_dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .cfg_if  (cfg_if.unit),
    .issue_if(issue_if.unit),
    .faw_if  (faw_if.faw)
  );

  tq_tb_clock u_clock (.clk(clk));

  // TESTBENCH STATE
  faw_ref      model;
  int unsigned seed;
  bit          inject;  // checker self-test instead of the regular run
  longint      cycle;
  longint      slot0;  // DRAM-clock time of slot 0 of this cycle's decision
  int          since_reset;  // 1 in the first cycle with rst_n high
  int unsigned checks;
  int unsigned mismatches;
  int unsigned checker_fires;
  int unsigned tb_errors;
  int unsigned acts_driven;
  int unsigned edge_faw;
  int unsigned edge_rrd_s;
  int unsigned edge_rrd_l;
  bit          skip_compare;
  int          rank_span;
  int          bg_span;

  // CONFIGURATION AND LANES
  task automatic set_timing(int tfaw, int trrd_s, int trrd_l);
    cfg_if.cfg.tfaw   = DIST_W'(tfaw);
    cfg_if.cfg.trrd_s = DIST_W'(trrd_s);
    cfg_if.cfg.trrd_l = DIST_W'(trrd_l);
  endtask

  task automatic clear_lanes();
    issue_if.lane = '0;
  endtask

  task automatic put_lane(int s, int l, bit valid, cmd_class_e cls, int r, int bg, int slot);
    issue_if.lane[s][l].valid = valid;
    issue_if.lane[s][l].cls   = cls;
    issue_if.lane[s][l].rank  = RANK_W'(r);
    issue_if.lane[s][l].bg    = BG_W'(bg);
    issue_if.lane[s][l].ba    = BA_W'($urandom);
    issue_if.lane[s][l].slot  = SLOT_W'(slot);
    issue_if.lane[s][l].index = CAND_W'(l);
  endtask

  // An activate the reference finds illegal is a fault of the scenario itself
  task automatic put_act(int s, int l, int r, int bg, int slot);
    int first;
    blocked_t prior;
    first = model.first_slot(s, r, bg, slot0);

    // Count activates placed the first clock a constraint allows
    prior = model.blocking(s, r, bg, slot0 + slot - 1);
    edge_faw += prior.faw;
    edge_rrd_s += prior.rrd_s;
    edge_rrd_l += prior.rrd_l;

    if (rst_n && slot < first) begin
      tb_errors++;
      $display("[%0d] scenario error: activate s%0d r%0d bg%0d slot %0d, first legal %0d", cycle,
               s, r, bg, slot, first);
    end
    put_lane(s, l, 1'b1, CLS_ACT, r, bg, slot);
  endtask

  // A command the tracker must ignore: not valid, or not an activate
  task automatic put_noise(int s, int l);
    cmd_class_e cls;
    if ($urandom_range(1)) begin
      put_lane(s, l, 1'b0, cmd_class_e'($urandom), below(NUM_RANKS), below(NUM_BG), below(NUM_SLOTS
               ));
    end else begin
      do begin
        cls = cmd_class_e'($urandom);
      end while (cls == CLS_ACT || cls == CLS_NONE);
      put_lane(s, l, 1'b1, cls, below(NUM_RANKS), below(NUM_BG), below(NUM_SLOTS));
    end
  endtask

  // COMPARISON
  function automatic int checker_flags();
    return $countones(u_dut.u_faw_track_chk.act_illegal) +
        $countones(u_dut.u_faw_track_chk.rank_twice) + $countones(u_dut.u_faw_track_chk.slot_late) +
        $countones(u_dut.u_faw_track_chk.slot_early);
  endfunction

  task automatic compare();
    int expected;
    int seen;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int g = 0; g < NUM_BG; g++) begin
          expected = model.first_slot(s, r, g, slot0);
          seen     = int'(faw_if.first_slot[s][r][g]);
          checks++;
          if (seen != expected) begin
            if (report(mismatches)) begin
              $display("[%0d] first_slot[%0d][%0d][%0d] expected %0d seen %0d (slot 0 at %0d)",
                       cycle, s, r, g, expected, seen, slot0);
            end
          end
        end
      end
    end
  endtask

  // A value worked out by hand from the specification, checked against the design
  task automatic expect_first(int s, int r, int bg, int expected, string label);
    checks++;
    if (int'(faw_if.first_slot[s][r][bg]) != expected) begin
      mismatches++;
      $display("[%0d] %s: first_slot[%0d][%0d][%0d] expected %0d seen %0d", cycle, label, s, r, bg,
               expected, faw_if.first_slot[s][r][bg]);
    end
  endtask

  task automatic expect_first_everywhere(int expected, string label);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int g = 0; g < NUM_BG; g++) expect_first(s, r, g, expected, label);
      end
    end
  endtask

  // CYCLE
  // Lanes are driven after the falling edge. The cycle's outputs are compared, its activates go
  // into the reference, and the rising edge closes it.
  task automatic tick();
    bit in_reset;
    #1;
    in_reset = !rst_n;
    if (!in_reset) begin
      if (!skip_compare) begin
        compare();
      end
      checker_fires += checker_flags();

      // Stop a failing run early, before the assertion messages reach the simulator's error limit
      if (mismatches + checker_fires + tb_errors > FAIL_LIMIT && !inject) begin
        finish_run();
      end
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int l = 0; l < NUM_PASS; l++) begin
          if (issue_if.lane[s][l].valid && issue_if.lane[s][l].cls == CLS_ACT) begin
            acts_driven++;
            model.add(s, int'(issue_if.lane[s][l].rank), int'(issue_if.lane[s][l].bg),
                      slot0 + longint'(issue_if.lane[s][l].slot), int'(cfg_if.cfg.tfaw),
                      int'(cfg_if.cfg.trrd_s), int'(cfg_if.cfg.trrd_l));
          end
        end
      end
    end

    @(negedge clk);
    cycle++;
    if (in_reset) begin
      model.reset();
      slot0       = -2 * longint'(NUM_SLOTS);
      since_reset = 1;
    end else begin
      slot0 += longint'(NUM_SLOTS);
      since_reset++;
    end
    clear_lanes();
  endtask

  task automatic quiet(int cycles);
    repeat (cycles) tick();
  endtask

  // RESET
  // Reset cycles carry activates on the bus, which the reset must override.
  task automatic reset_block(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        put_lane(s, 0, 1'b1, CLS_ACT, below(NUM_RANKS), below(NUM_BG), below(NUM_SLOTS));
      end
      tick();
    end
    rst_n = 1'b1;
  endtask

  // First legal slot of offer n against the reset state alone: 8*(n-1) + k >= 255
  function automatic int reset_rule_first(int offer);
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (8 * (offer - 1) + k >= 255) begin
        return k;
      end
    end
    return NUM_SLOTS;
  endfunction

  // Offer n is decided in the cycle with since_reset equal to n + 2
  task automatic check_reset_rule(string label);
    set_timing(32, 8, 13);
    while (since_reset < 2 + 32) begin
      expect_first_everywhere(reset_rule_first(since_reset - 2), label);
      tick();
    end

    // Offer 32: slot 7 is the first legal one
    expect_first(0, 0, 0, 7, {label, " offer 32"});
    put_act(0, 0, 0, 0, 7);
    put_act(1, 1, 3, 5, 7);
    tick();
    expect_first(0, 1, 0, 0, {label, " offer 33"});
    expect_first(0, 0, 1, 7, {label, " offer 33 tRRD_S"});
  endtask

  // DIRECTED CASES
  task automatic case_slot7_slot0();
    set_timing(32, 8, 12);
    quiet(SETTLE_CYCLES);

    put_act(0, 0, 0, 0, 7);
    tick();
    expect_first(0, 0, 1, 7, "slot 7 then slot 0, same rank");
    expect_first(0, 0, 0, 8, "slot 7 then slot 0, same bank group");
    expect_first(0, 1, 0, 0, "slot 7 then slot 0, other rank");

    put_act(0, 0, 1, 0, 0);
    put_act(0, 1, 0, 1, 7);
    tick();
    expect_first(0, 0, 0, 7, "second activate at tRRD_S");
    expect_first(0, 0, 2, 7, "second activate at tRRD_S");
    expect_first(0, 0, 1, 8, "second activate at tRRD_S");
    expect_first(0, 1, 0, 4, "other rank one clock later");
    expect_first(0, 1, 2, 0, "other rank one clock later");
    quiet(SETTLE_CYCLES);
  endtask

  // Four activates one cycle apart, the fifth held by tFAW
  task automatic case_faw_boundary(int tfaw, int expected_slot);
    set_timing(tfaw, 8, 8);
    quiet(SETTLE_CYCLES);

    for (int i = 0; i < 4; i++) begin
      put_act(1, 0, 2, i, 0);
      tick();
    end
    expect_first(1, 2, 4, 8, $sformatf("tFAW %0d, fifth activate at tFAW-1", tfaw));
    tick();
    expect_first(1, 2, 4, expected_slot, $sformatf("tFAW %0d, fifth activate at tFAW", tfaw));
    put_act(1, 0, 2, 4, expected_slot);
    tick();
    expect_first(1, 2, 5, expected_slot, $sformatf("tFAW %0d, sixth activate", tfaw));
    quiet(SETTLE_CYCLES);
  endtask

  task automatic case_rrd_long_short();
    set_timing(64, 8, 13);
    quiet(SETTLE_CYCLES);

    put_act(0, 0, 2, 5, 5);
    tick();
    expect_first(0, 2, 5, 8, "tRRD_L, same bank group");
    expect_first(0, 2, 0, 5, "tRRD_S, other bank group");

    put_act(0, 1, 2, 6, 5);
    tick();
    expect_first(0, 2, 5, 5, "tRRD_S binds over an older tRRD_L");
    expect_first(0, 2, 6, 8, "tRRD_L of the second activate");
    expect_first(0, 2, 0, 5, "tRRD_S of the second activate");
    tick();
    expect_first(0, 2, 6, 2, "tRRD_L expiring");
    expect_first(0, 2, 5, 0, "tRRD_L expired");

    put_act(0, 0, 2, 6, 2);
    tick();
    expect_first(0, 2, 6, 7, "tRRD_L after an activate at tRRD_L");
    expect_first(0, 2, 1, 2, "tRRD_S after an activate at tRRD_L");
    quiet(SETTLE_CYCLES);
  endtask

  task automatic case_two_per_subch();
    set_timing(32, 8, 12);
    quiet(SETTLE_CYCLES);

    put_act(0, 0, 2, 3, 1);
    put_act(0, 1, 3, 3, 5);
    put_act(1, 0, 0, 7, 6);
    put_act(1, 1, 2, 3, 2);
    tick();
    expect_first(0, 2, 3, 5, "two per subchannel");
    expect_first(0, 2, 0, 1, "two per subchannel");
    expect_first(0, 3, 3, 8, "two per subchannel");
    expect_first(0, 3, 0, 5, "two per subchannel");
    expect_first(0, 0, 3, 0, "two per subchannel, idle rank");
    expect_first(1, 0, 7, 8, "two per subchannel");
    expect_first(1, 0, 1, 6, "two per subchannel");
    expect_first(1, 2, 3, 6, "two per subchannel");
    expect_first(1, 2, 4, 2, "two per subchannel");
    expect_first(1, 3, 3, 0, "two per subchannel, idle rank");
    quiet(SETTLE_CYCLES);
  endtask

  // Running distances keep the TIMING they started with
  task automatic case_timing_change();
    set_timing(32, 8, 12);
    quiet(SETTLE_CYCLES);

    put_act(0, 0, 1, 2, 0);
    tick();
    set_timing(48, 20, 24);
    expect_first(0, 1, 0, 0, "old tRRD_S after a commit");
    expect_first(0, 1, 2, 4, "old tRRD_L after a commit");

    put_act(0, 0, 1, 0, 0);
    tick();
    expect_first(0, 1, 0, 8, "new tRRD_L");
    expect_first(0, 1, 3, 8, "new tRRD_S");
    tick();
    expect_first(0, 1, 0, 8, "new tRRD_L");
    expect_first(0, 1, 3, 4, "new tRRD_S");
    tick();
    expect_first(0, 1, 0, 0, "new tRRD_L expired");

    // Shorter values while long tFAW distances run
    set_timing(255, 8, 8);
    for (int i = 0; i < 4; i++) begin
      put_act(1, 0, 1, i, 0);
      tick();
    end
    set_timing(16, 8, 8);
    expect_first(1, 1, 4, 8, "tFAW of 255 still running");
    quiet(26);
    expect_first(1, 1, 4, 8, "tFAW of 255 still running");
    tick();
    expect_first(1, 1, 4, 7, "tFAW of 255 expiring");
    quiet(SETTLE_CYCLES);
  endtask

  // RANDOM TRAFFIC
  task automatic random_timing();
    int trrd_s;
    int trrd_l;
    int tfaw;
    int kind;
    kind = below(8);
    case (kind)
      0: begin
        trrd_s = int'($urandom_range(255, 8));
        trrd_l = int'($urandom_range(255, trrd_s));
        tfaw   = int'($urandom_range(255, trrd_l));
      end
      1: begin
        trrd_s = 8;
        trrd_l = 8;
        tfaw   = 8;
      end
      default: begin
        trrd_s = int'($urandom_range(16, 8));
        trrd_l = trrd_s + int'($urandom_range(12));
        tfaw   = trrd_l + int'($urandom_range(48));
      end
    endcase
    set_timing(tfaw, trrd_s, trrd_l);
  endtask

  task automatic random_cycle();
    int count;
    int ranks [NUM_PASS];
    int lane;
    int bg;
    int first;
    int slot;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      count = int'($urandom_range(NUM_PASS));
      ranks[0] = below(rank_span);
      ranks[1] = (ranks[0] + 1 + int'($urandom_range(NUM_RANKS - 2))) % NUM_RANKS;
      if (rank_span == 1) begin
        count = (count > 0) ? 1 : 0;
      end
      lane = 0;
      for (int i = 0; i < count; i++) begin
        bg    = below(bg_span);
        first = model.first_slot(s, ranks[i], bg, slot0);
        if (first < NUM_SLOTS) begin
          slot = ($urandom_range(1)) ? first : int'($urandom_range(NUM_SLOTS - 1, first));
          put_act(s, lane, ranks[i], bg, slot);
          lane++;
        end
      end
      for (int l = lane; l < NUM_PASS; l++) begin
        if ($urandom_range(2) == 0) begin
          put_noise(s, l);
        end
      end
    end
    tick();
  endtask

  task automatic random_traffic(int cycles);
    for (int c = 0; c < cycles; c++) begin
      if (c % 500 == 0) begin
        rank_span = int'($urandom_range(NUM_RANKS, 1));
        bg_span   = ($urandom_range(1)) ? int'($urandom_range(2, 1)) : NUM_BG;
      end
      if ($urandom_range(300) == 0) begin
        random_timing();
      end
      if ($urandom_range(4000) == 0) begin
        reset_block(int'($urandom_range(3, 1)));
      end
      random_cycle();
    end
  endtask

  // CHECKER SELF-TEST
  // Each fault must raise exactly its own checker flag, in its own cycle.
  task automatic expect_flag(int expected, string label);
    int seen;
    #1;
    seen = checker_flags();
    if (seen != expected) begin
      tb_errors++;
      $display("[%0d] checker self-test %s: expected %0d flags, seen %0d", cycle, label, expected,
               seen);
    end
  endtask

  task automatic checker_self_test();
    int first;
    $display("checker self-test: the assertion errors below are expected");
    set_timing(32, 8, 12);
    quiet(SETTLE_CYCLES);

    // Activate one slot before its first legal slot
    put_act(0, 0, 1, 1, 3);
    tick();
    first = model.first_slot(0, 1, 2, slot0);
    put_lane(0, 0, 1'b1, CLS_ACT, 1, 2, first - 1);
    expect_flag(1, "early activate");
    tick();

    // First slot earlier and later than legal
    quiet(SETTLE_CYCLES);
    put_act(1, 0, 2, 4, 6);
    tick();
    skip_compare = 1'b1;
    force faw_if.first_slot[1][2][4] = FIRST_SLOT_W'(5);
    expect_flag(1, "early first slot");
    tick();
    force faw_if.first_slot[1][2][4] = FIRST_SLOT_W'(6);
    expect_flag(1, "late first slot");
    tick();
    release faw_if.first_slot[1][2][4];
    skip_compare = 1'b0;
    expect_flag(0, "released");
    tick();

    // Two activates to one rank in one cycle, then a reset to bring the reference back in step
    quiet(SETTLE_CYCLES);
    skip_compare = 1'b1;
    put_act(0, 0, 3, 0, 0);
    put_act(0, 1, 3, 5, 4);
    expect_flag(1, "two activates to one rank");
    tick();
    skip_compare = 1'b0;
    reset_block(1);
    quiet(4);
    expect_flag(0, "after reset");

    if (checker_fires != 4) begin
      tb_errors++;
      $display("checker self-test: expected 4 flags in all, seen %0d", checker_fires);
    end
    checker_fires = 0;
  endtask

  // SUMMARY
  task automatic finish_run();
    string mode;
    string stats;
    bit    pass;
    mode = inject ? "inject" : "regular";
    stats = $sformatf(
        "seed=%0d mode=%s cycles=%0d activates=%0d edges(tFAW/tRRD_S/tRRD_L)=%0d/%0d/%0d",
        seed,
        mode,
        cycle,
        acts_driven,
        edge_faw,
        edge_rrd_s,
        edge_rrd_l
    );
    pass = mismatches == 0 && checker_fires == 0 && tb_errors == 0 && checks > 0;
    if (pass) $display("tb_faw %s checks=%0d mismatches=0 PASS", stats, checks);
    else
      $display("tb_faw %s checks=%0d mismatches=%0d checker=%0d scenario=%0d FAIL", stats, checks,
               mismatches, checker_fires, tb_errors);
    end_run(pass, "tb_faw");
  endtask

  // MAIN
  initial begin
    seed = seed_from_args();
    if (!$value$plusargs("inject=%d", inject)) begin
      inject = 1'b0;
    end
    model             = new();
    cycle             = 0;
    slot0             = 0;
    since_reset       = 0;
    checks            = 0;
    mismatches        = 0;
    checker_fires     = 0;
    tb_errors         = 0;
    acts_driven       = 0;
    skip_compare      = 1'b0;
    rank_span         = NUM_RANKS;
    bg_span           = NUM_BG;

    `TQ_TB_IDLE_CFG(cfg_if)
    `TQ_TB_IDLE_ISSUE(issue_if)
    set_timing(32, 8, 13);
    rst_n = 1'b0;
    @(negedge clk);

    reset_block(3);
    check_reset_rule("reset rule");

    if (inject) begin
      checker_self_test();
    end else begin
      case_slot7_slot0();
      case_faw_boundary(40, 0);
      case_faw_boundary(43, 3);
      case_rrd_long_short();
      case_two_per_subch();
      case_timing_change();

      random_traffic(RANDOM_CYCLES / 2);
      quiet(IDLE_GAP);
      expect_first_everywhere(0, "after a long idle gap");
      random_traffic(RANDOM_CYCLES / 2);

      // Reset in the middle of traffic, then the reset rule again
      random_traffic(200);
      reset_block(1);
      check_reset_rule("reset in traffic");
      random_traffic(1000);
    end

    finish_run();
  end

endmodule
