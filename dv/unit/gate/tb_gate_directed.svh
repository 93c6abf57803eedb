// WIDTH
task automatic test_width();
  stim_t stim;
  stim = empty_stim();
  stim.cand[0][0] = make_cand(CLS_PRE_PB, 0, 0, 0, 0);
  stim.cand[0][1] = make_cand(CLS_PRE_PB, 0, 0, 1, 2);
  stim.cand[0][2] = make_cand(CLS_PRE_PB, 1, 3, 2, 4);
  stim.cand[0][3] = make_cand(CLS_REF_AB, 2, 0, 0, 6);
  stim.cand[1][0] = make_cand(CLS_RD, 0, 0, 0, 0);
  stim.cand[1][1] = make_cand(CLS_RD, 0, 1, 0, 2);
  stim.cand[1][2] = make_cand(CLS_WR, 1, 0, 0, 4);
  run_cycle(stim);
  expect_offer("width four", 0, OUT_PASS, OUT_PASS, OUT_WIDTH, OUT_WIDTH);
  expect_offer("width three", 1, OUT_PASS, OUT_PASS, OUT_WIDTH, OUT_NONE);
  expect_lane("width four", 0, 0, 0, 1);
  expect_lane("width four", 0, 1, 1, 1);
  expect_lane("width three", 1, 0, 0);
  expect_lane("width three", 1, 1, 1);
  idle(HOLD_OFFERS);

  // A throttle leave-out lets the next two pass, the last is dropped by width
  stim = empty_stim();
  stim.rd_allow[0] = '0;
  stim.cand[0][0] = make_cand(CLS_RD, 0, 2, 2, 0);
  stim.cand[0][1] = make_cand(CLS_PRE_PB, 1, 2, 2, 2);
  stim.cand[0][2] = make_cand(CLS_MODE, 3, 0, 0, 3);
  stim.cand[0][3] = make_cand(CLS_REF_SB, 2, 0, 1, 5);
  stim.cand[1][1] = make_cand(CLS_RD, 0, 0, 0, 1);
  stim.cand[1][3] = make_cand(CLS_WR, 2, 0, 0, 4);
  run_cycle(stim);
  expect_offer("width after throttle", 0, OUT_THROTTLE, OUT_PASS, OUT_PASS, OUT_WIDTH);
  expect_lane("width after throttle", 0, 0, 1, 1);
  expect_lane("width after throttle", 0, 1, 2, 1);
  expect_offer("gaps", 1, OUT_NONE, OUT_PASS, OUT_NONE, OUT_PASS);
  expect_lane("gaps", 1, 0, 1);
  expect_lane("gaps", 1, 1, 3);
  idle(HOLD_OFFERS);

  // One candidate uses lane 0 only
  stim = empty_stim();
  stim.cand[1][2] = make_cand(CLS_ACT, 3, 7, 3, 6);
  run_cycle(stim);
  expect_lane("single", 1, 0, 2);
  expect_lane("single", 1, 1, -1);
  expect_lane("single", 0, 0, -1);
  idle(1);
  expect_true("single phy",
              seen.phy_valid[1] == 2'b01 && seen.accept[1] == 4'b0100 &&
              seen.phy_slot[1][0] == 3'd6 && seen.phy_cs[1][0] == 2'd3,
              "PHY lane 0 of subchannel 1");
  idle(HOLD_OFFERS);
endtask

// HOLDS
task automatic test_holds();
  stim_t stim;
  stim_t retry;

  // Throttled read at offer t, the bank is held for t+1..t+3 and free at t+4
  retry = empty_stim();
  retry.cand[0][0] = make_cand(CLS_RD, 0, 1, 1, 0);
  stim = retry;
  stim.rd_allow[0] = '0;
  run_cycle(stim);
  expect_outcome("hold arm", 0, 0, OUT_THROTTLE);
  idle(HOLD_OFFERS);
  run_cycle(retry);
  expect_outcome("hold expired", 0, 0, OUT_PASS);
  idle(HOLD_OFFERS);

  // Held candidates renew the hold, other banks, ranks and subchannels are free
  run_cycle(stim);
  expect_outcome("hold arm", 0, 0, OUT_THROTTLE);
  stim = retry;
  stim.cand[0][1] = make_cand(CLS_RD, 0, 1, 2, 2);
  stim.cand[0][2] = make_cand(CLS_WR, 1, 1, 1, 4);
  stim.cand[1][0] = make_cand(CLS_RD, 0, 1, 1, 0);
  run_cycle(stim);
  expect_offer("held", 0, OUT_HELD, OUT_PASS, OUT_PASS, OUT_NONE);
  expect_outcome("other subchannel", 1, 0, OUT_PASS);
  idle(HOLD_OFFERS - 1);
  stim = empty_stim();
  stim.cand[0][0] = make_cand(CLS_PRE_SB, 0, 0, 1, 3);
  run_cycle(stim);
  expect_outcome("renewed", 0, 0, OUT_HELD);
  idle(HOLD_OFFERS - 1);
  stim = empty_stim();
  stim.cand[0][0] = make_cand(CLS_REF_AB, 0, 0, 0, 5);
  run_cycle(stim);
  expect_outcome("renewed twice", 0, 0, OUT_HELD);
  idle(HOLD_OFFERS);
  run_cycle(retry);
  expect_outcome("renewal expired", 0, 0, OUT_PASS);
  idle(HOLD_OFFERS);

  // Every leave-out arms a hold: width, timing and RAA
  stim = empty_stim();
  stim.cand[0][0] = make_cand(CLS_PRE_PB, 1, 0, 0, 0);
  stim.cand[0][1] = make_cand(CLS_PRE_PB, 1, 0, 1, 1);
  stim.cand[0][2] = make_cand(CLS_RD, 0, 1, 3, 2);
  stim.cand[0][3] = make_cand(CLS_ACT, 0, 2, 0, 4);
  stim.cand[1][0] = make_cand(CLS_ACT, 2, 5, 1, 0);
  stim.cand[1][1] = make_cand(CLS_ACT, 3, 5, 2, 2);
  stim.first_slot[1][2][5] = FIRST_SLOT_W'(NUM_SLOTS);
  stim.act_block[1][3][5*BANKS_PER_BG+2] = 1'b1;
  run_cycle(stim);
  expect_offer("leave-outs", 0, OUT_PASS, OUT_PASS, OUT_WIDTH, OUT_WIDTH);
  expect_offer("leave-outs", 1, OUT_TIMING, OUT_RAA, OUT_NONE, OUT_NONE);
  stim = empty_stim();
  stim.cand[0][0] = make_cand(CLS_WR, 0, 1, 3, 0);
  stim.cand[0][1] = make_cand(CLS_PRE_PB, 0, 2, 0, 2);
  stim.cand[0][2] = make_cand(CLS_PRE_PB, 1, 0, 0, 4);
  stim.cand[1][0] = make_cand(CLS_RD, 2, 5, 1, 0);
  stim.cand[1][1] = make_cand(CLS_PRE_SB, 3, 0, 2, 2);
  run_cycle(stim);
  expect_offer("held after leave-outs", 0, OUT_HELD, OUT_HELD, OUT_PASS, OUT_NONE);
  expect_offer("held after leave-outs", 1, OUT_HELD, OUT_HELD, OUT_NONE, OUT_NONE);
  idle(HOLD_OFFERS);
endtask

// RULE 4 REPLAY
// Offer k reaches the gate in cycle k+2 and the scheduler uses its response for offer k+4, so
// a replay reaches the gate four cycles after the newest held candidate of its scope.
task automatic test_replay();
  stim_t first;
  stim_t second;
  stim_t third;
  stim_t stim;
  first = empty_stim();
  first.cand[0][0] = make_cand(CLS_RD, 1, 4, 2, 0);
  second = empty_stim();
  second.cand[0][0] = make_cand(CLS_RD, 1, 4, 2, 0);
  third = empty_stim();
  third.cand[0][0] = make_cand(CLS_WR, 1, 4, 2, 2);

  stim = first;
  stim.rd_allow[0] = '0;
  run_cycle(stim);
  expect_outcome("replay first", 0, 0, OUT_THROTTLE);
  run_cycle(second);
  expect_outcome("replay blind second", 0, 0, OUT_HELD);
  run_cycle(third);
  expect_outcome("replay blind third", 0, 0, OUT_HELD);
  expect_true("replay response", seen.accept[0] == '0, "first read accepted");
  idle(3);
  run_cycle(first);
  expect_outcome("replay first again", 0, 0, OUT_PASS);
  run_cycle(second);
  expect_outcome("replay second again", 0, 0, OUT_PASS);
  run_cycle(third);
  expect_outcome("replay third again", 0, 0, OUT_PASS);
  idle(HOLD_OFFERS);
endtask

// A scheduler model keeping rules 2 to 4 against random throttles
task automatic test_scheduler();
  sched_model sched [NUM_SUBCH];
  int         drain;
  for (int s = 0; s < NUM_SUBCH; s++) sched[s] = new($sformatf("subchannel %0d", s));
  base.starve_bound = 16'd64;
  reset_block(1);
  drain = 0;
  for (int m = 0; m < SCHED_CYCLES + 400; m++) begin
    stim_t stim;
    int    offer;
    bit    busy;
    offer = m;
    stim  = empty_stim();
    if (m < SCHED_CYCLES) begin
      random_permits(stim, 40);
      stim.first_slot = '0;
      stim.act_block  = '0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if ($urandom_range(99) < 5) stim.act_block[s][r] = NUM_BANKS'($urandom);
        end
      end
    end
    busy = 0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      cand_t [NUM_CAND-1:0] cands;
      if (m < SCHED_CYCLES) begin
        while (sched[s].queue.size() < 12 && $urandom_range(99) < 80) sched[s].add_random();
      end
      sched[s].learn(offer - 4);
      sched[s].make_offer(offer, cands);
      stim.cand[s] = cands;
      if (sched[s].queue.size() != 0) busy = 1;
    end
    run_cycle(stim);
    for (int s = 0; s < NUM_SUBCH; s++) sched[s].respond(offer - 1, seen.accept[s]);
    if (m >= SCHED_CYCLES && !busy) break;
  end
  for (int s = 0; s < NUM_SUBCH; s++) begin
    sched[s].learn(1 << 30);
    if (sched[s].queue.size() != 0)
      sched[s].error($sformatf("%0d commands never passed", sched[s].queue.size()));
    sched_errors += sched[s].errors;
    sched_passes += sched[s].passes;
    sched_replays += sched[s].replays;
  end
  expect_true("scheduler", sched_passes > SCHED_CYCLES && sched_replays > 100, $sformatf(
              "%0d passes and %0d replays", sched_passes, sched_replays));
  base.starve_bound = BOUND_QUIET;
  reset_block(1);
endtask

// SAME-OFFER ORDER (overlapping scopes, which only an illegal scheduler offers)
task automatic test_order();
  stim_t stim;
  stim = empty_stim();
  stim.rd_allow[0] = '0;
  stim.cand[0][0] = make_cand(CLS_RD, 0, 3, 3, 0);
  stim.cand[0][1] = make_cand(CLS_WR, 0, 3, 3, 2);
  stim.cand[0][2] = make_cand(CLS_RD, 1, 3, 3, 4);
  stim.cand[0][3] = make_cand(CLS_REF_AB, 0, 0, 0, 6);
  stim.cand[1][0] = make_cand(CLS_RD, 0, 3, 3, 0);
  stim.cand[1][1] = make_cand(CLS_PRE_PB, 0, 3, 3, 2);
  stim.cand[1][2] = make_cand(CLS_REF_SB, 0, 0, 3, 3);
  run_cycle(stim);
  expect_offer("order after leave-out", 0, OUT_THROTTLE, OUT_ORDER, OUT_THROTTLE, OUT_ORDER);
  expect_offer("order after pass", 1, OUT_PASS, OUT_PASS, OUT_WIDTH, OUT_NONE);
  idle(HOLD_OFFERS);

  // Order is checked before width, and against a timing leave-out
  stim = empty_stim();
  stim.first_slot[0][2][6] = FIRST_SLOT_W'(NUM_SLOTS);
  stim.cand[0][0] = make_cand(CLS_ACT, 2, 6, 0, 0);
  stim.cand[0][1] = make_cand(CLS_PRE_PB, 2, 6, 0, 2);
  stim.cand[0][2] = make_cand(CLS_PRE_PB, 2, 6, 1, 3);
  stim.cand[0][3] = make_cand(CLS_RD, 3, 0, 0, 4);
  stim.cand[1][0] = make_cand(CLS_PRE_PB, 1, 0, 0, 0);
  stim.cand[1][1] = make_cand(CLS_PRE_PB, 1, 0, 1, 1);
  stim.rd_allow[1] = '0;
  stim.cand[1][2] = make_cand(CLS_RD, 2, 1, 1, 2);
  stim.cand[1][3] = make_cand(CLS_PRE_SB, 2, 0, 1, 4);
  run_cycle(stim);
  expect_offer("order and timing", 0, OUT_TIMING, OUT_ORDER, OUT_PASS, OUT_PASS);
  expect_offer("order before width", 1, OUT_PASS, OUT_PASS, OUT_WIDTH, OUT_ORDER);
  idle(HOLD_OFFERS);
endtask

// SLOT 7 INTO THE NEXT OFFER (an illegal offer that only the bound checker notices)
task automatic test_slot7_spill();
  stim_t       stim;
  int unsigned failures_before;
  int unsigned offer_before;
  int unsigned phy_before;

  // Slot 0 of the other subchannel and slot 1 of the same one are free
  failures_before = dut.u_chk.failures;
  stim = empty_stim();
  stim.cand[0][0] = make_cand(CLS_RD, 0, 0, 0, 7);
  run_cycle(stim);
  stim = empty_stim();
  stim.cand[0][0] = make_cand(CLS_PRE_PB, 1, 0, 0, 1);
  stim.cand[1][0] = make_cand(CLS_PRE_PB, 1, 0, 0, 0);
  run_cycle(stim);
  idle(2);
  expect_true("slot 7 legal", dut.u_chk.failures == failures_before, $sformatf(
              "the checker failed %0d times", dut.u_chk.failures - failures_before));

  // A precharge in slot 0 under the second word of a slot 7 read, both passed
  failures_before = dut.u_chk.failures;
  offer_before = dut.u_chk.offer_spill_failures;
  phy_before = dut.u_chk.phy_spill_failures;
  stim = empty_stim();
  stim.cand[0][0] = make_cand(CLS_RD, 0, 1, 0, 7);
  run_cycle(stim);
  expect_outcome("slot 7 read", 0, 0, OUT_PASS);
  stim = empty_stim();
  stim.cand[0][0] = make_cand(CLS_PRE_PB, 1, 1, 0, 0);
  run_cycle(stim);
  expect_outcome("slot 0 after slot 7", 0, 0, OUT_PASS);
  idle(2);
  expect_true("slot 7 offer", dut.u_chk.offer_spill_failures == offer_before + 1, $sformatf(
              "scheduler-side check fired %0d times, expected once",
              dut.u_chk.offer_spill_failures - offer_before));
  expect_true("slot 7 phy", dut.u_chk.phy_spill_failures == phy_before + 1, $sformatf(
              "PHY-side check fired %0d times, expected once",
              dut.u_chk.phy_spill_failures - phy_before));
  expect_true("slot 7 only", dut.u_chk.failures == failures_before + 2, $sformatf(
              "the checker failed %0d times, expected twice", dut.u_chk.failures - failures_before));
  chk_expected += 2;
  idle(HOLD_OFFERS);
endtask

// FIRST LEGAL SLOT
task automatic test_first_slot();
  for (int slot = 0; slot < NUM_SLOTS; slot++) begin
    int unsigned limits[4];
    limits = '{0, slot, slot + 1, NUM_SLOTS};
    foreach (limits[i]) begin
      stim_t stim;
      int    rank;
      rank = (slot + i) % NUM_RANKS;
      stim = empty_stim();
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int g = 0; g < NUM_BG; g++) stim.first_slot[1][r][g] = FIRST_SLOT_W'(NUM_SLOTS);
      end
      stim.first_slot[1][rank][slot] = FIRST_SLOT_W'(limits[i]);
      stim.first_slot[1][rank][(slot+1)%NUM_BG] = FIRST_SLOT_W'(NUM_SLOTS);
      stim.cand[1][1] = make_cand(CLS_ACT, rank, slot, i, slot);
      run_cycle(stim);
      expect_outcome($sformatf("first slot %0d slot %0d", limits[i], slot), 1, 1,
                     (slot >= limits[i]) ? OUT_PASS : OUT_TIMING);
      idle(HOLD_OFFERS);
    end
  end
endtask

// TWO ACTIVATES TO ONE RANK
task automatic test_two_activates();
  stim_t stim;
  stim = empty_stim();
  stim.cand[0][0] = make_cand(CLS_ACT, 0, 0, 0, 0);
  stim.cand[0][1] = make_cand(CLS_ACT, 0, 1, 0, 3);
  stim.cand[0][2] = make_cand(CLS_ACT, 1, 1, 0, 6);
  stim.cand[1][0] = make_cand(CLS_ACT, 2, 0, 0, 0);
  stim.cand[1][1] = make_cand(CLS_ACT, 2, 4, 1, 3);
  stim.act_block[1][2][0] = 1'b1;
  run_cycle(stim);
  expect_offer("second activate", 0, OUT_PASS, OUT_TIMING, OUT_PASS, OUT_NONE);
  expect_offer("first activate blocked", 1, OUT_RAA, OUT_PASS, OUT_NONE, OUT_NONE);
  idle(HOLD_OFFERS);

  stim = empty_stim();
  stim.first_slot[0][3][2] = FIRST_SLOT_W'(7);
  stim.cand[0][0] = make_cand(CLS_ACT, 3, 2, 0, 5);
  stim.cand[0][1] = make_cand(CLS_ACT, 3, 3, 0, 7);
  stim.rank_ok[1][1] = 1'b0;
  stim.cand[1][0] = make_cand(CLS_ACT, 1, 0, 0, 0);
  stim.cand[1][1] = make_cand(CLS_ACT, 1, 1, 0, 3);
  run_cycle(stim);
  expect_offer("first activate early", 0, OUT_TIMING, OUT_PASS, OUT_NONE, OUT_NONE);
  expect_offer("both throttled", 1, OUT_THROTTLE, OUT_THROTTLE, OUT_NONE, OUT_NONE);
  idle(HOLD_OFFERS);
endtask

// RAA
task automatic test_raa();
  stim_t stim;
  stim = empty_stim();
  stim.act_block[0][1] = 32'h0000_0100;
  stim.cand[0][0] = make_cand(CLS_ACT, 1, 2, 0, 0);
  stim.cand[0][1] = make_cand(CLS_RD, 1, 2, 1, 2);
  stim.cand[0][2] = make_cand(CLS_ACT, 2, 2, 0, 4);
  stim.rank_ok[1][0] = 1'b0;
  stim.act_block[1][0] = '1;
  stim.cand[1][0] = make_cand(CLS_ACT, 0, 5, 1, 0);
  stim.cand[1][1] = make_cand(CLS_PRE_PB, 0, 5, 2, 2);
  run_cycle(stim);
  expect_offer("raa", 0, OUT_RAA, OUT_PASS, OUT_PASS, OUT_NONE);
  expect_offer("raa before throttle", 1, OUT_RAA, OUT_PASS, OUT_NONE, OUT_NONE);
  idle(HOLD_OFFERS);

  stim = empty_stim();
  stim.act_block[0][1] = 32'h0000_0100;
  stim.first_slot[0][1][2] = FIRST_SLOT_W'(NUM_SLOTS);
  stim.cand[0][0] = make_cand(CLS_ACT, 1, 2, 0, 1);
  stim.cand[0][1] = make_cand(CLS_RD, 1, 2, 1, 3);
  run_cycle(stim);
  expect_offer("timing before raa", 0, OUT_TIMING, OUT_PASS, OUT_NONE, OUT_NONE);
  idle(HOLD_OFFERS);

  // Reads and precharges to a blocked bank pass
  stim = empty_stim();
  stim.act_block[0][1] = 32'h0000_0100;
  stim.cand[0][0] = make_cand(CLS_RD, 1, 2, 0, 1);
  stim.cand[1][0] = make_cand(CLS_PRE_PB, 1, 2, 0, 1);
  stim.act_block[1][1] = 32'h0000_0100;
  run_cycle(stim);
  expect_outcome("raa read", 0, 0, OUT_PASS);
  expect_outcome("raa precharge", 1, 0, OUT_PASS);
  idle(HOLD_OFFERS);
endtask

// PERMITS
function automatic bit act_permit(bit rank_ok, bit min_share_ok, int subch_allow, int chan_allow,
                                  bit emergency, bit emer_rank_ok, int n);
  bit ok;
  ok = min_share_ok || (rank_ok && subch_allow >= n && chan_allow >= n);
  return ok && (!emergency || emer_rank_ok);
endfunction

function automatic bit col_permit(int allow, int emer_allow, bit emergency, int n);
  return allow >= n && (!emergency || emer_allow >= n);
endfunction

task automatic test_act_permits();
  int unsigned bank;
  bank = 0;
  for (int n = 1; n <= 2; n++) begin
    for (int permits = 0; permits < 2 * 2 * 3 * 3 * 2 * 2; permits++) begin
      stim_t stim;
      bit    rank_ok;
      bit    min_share_ok;
      int    subch_allow;
      int    chan_allow;
      bit    emergency;
      bit    emer_rank_ok;
      bit    permitted;
      rank_ok        = permits % 2 == 1;
      min_share_ok   = (permits / 2) % 2 == 1;
      subch_allow    = (permits / 4) % 3;
      chan_allow     = (permits / 12) % 3;
      emer_rank_ok   = (permits / 36) % 2 == 1;
      emergency      = (permits / 72) % 2 == 1;
      stim           = empty_stim();
      stim.emergency = emergency;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        stim.rank_ok[s][2]      = rank_ok;
        stim.min_share_ok[s][2] = min_share_ok;
        stim.subch_allow[s]     = ALLOW_W'(subch_allow);
        stim.chan_allow[s]      = ALLOW_W'(chan_allow);
        stim.emer_rank_ok[s][2] = emer_rank_ok;
        // A helper activate that the minimum share passes makes n = 2
        stim.min_share_ok[s][0] = 1'b1;
        stim.emer_rank_ok[s][0] = 1'b1;
        // A read that passes first does not count for activates
        if (n == 2) stim.cand[s][0] = make_cand(CLS_ACT, 0, bank / 4, bank % 4, 0);
        else stim.cand[s][1] = make_cand(CLS_RD, 1, bank / 4, bank % 4, 2);
        stim.cand[s][2] = make_cand(CLS_ACT, 2, bank / 4, bank % 4, 4 + s);
      end
      // Subchannel 1 places the activate first to show the index does not matter
      if (n == 1) begin
        stim.cand[1][0] = stim.cand[1][2];
        stim.cand[1][2] = '0;
      end
      run_cycle(stim);
      permitted =
          act_permit(rank_ok, min_share_ok, subch_allow, chan_allow, emergency, emer_rank_ok, n);
      expect_outcome($sformatf("activate permit %0d n %0d", permits, n), 0, 2,
                     permitted ? OUT_PASS : OUT_THROTTLE);
      if (n == 1)
        expect_outcome($sformatf("activate permit %0d n %0d", permits, n), 1, 0,
                       permitted ? OUT_PASS : OUT_THROTTLE);
      expect_true("activate stalled",
                  seen.stalled[0][2] == !permitted &&
                  seen.withheld[0][2] == (permitted ? 3'b000 : 3'b001) &&
                  seen.charged[0][2] == (permitted ? 3'b001 : 3'b000),
                  "stalled, withheld, charged");
      bank = (bank + 1) % NUM_BANKS;
    end
  end
endtask

task automatic test_col_permits();
  int unsigned bank;
  bank = 0;
  for (int kind = 1; kind <= 2; kind++) begin
    cmd_class_e cls;
    cmd_class_e other;
    cls   = (kind == 1) ? CLS_RD : CLS_WR;
    other = (kind == 1) ? CLS_WR : CLS_RD;
    for (int helper = 0; helper < 4; helper++) begin
      for (int permits = 0; permits < 3 * 3 * 2; permits++) begin
        stim_t stim;
        int    allow;
        int    emer_allow;
        bit    emergency;
        bit    helper_pass;
        int    n;
        allow                 = permits % 3;
        emer_allow            = (permits / 3) % 3;
        emergency             = permits >= 9;
        stim                  = empty_stim();
        stim.emergency        = emergency;
        stim.rd_allow[0]      = (kind == 1) ? ALLOW_W'(allow) : ALLOW_W'(NUM_PASS);
        stim.wr_allow[0]      = (kind == 2) ? ALLOW_W'(allow) : ALLOW_W'(NUM_PASS);
        stim.emer_rd_allow[0] = (kind == 1) ? ALLOW_W'(emer_allow) : ALLOW_W'(NUM_PASS);
        stim.emer_wr_allow[0] = (kind == 2) ? ALLOW_W'(emer_allow) : ALLOW_W'(NUM_PASS);
        // Helper 1 is exempt by col_exempt, 2 is judged by the same permits, 3 is the other kind
        stim.col_exempt[0][0] = helper == 1;
        case (helper)
          1, 2: stim.cand[0][0] = make_cand(cls, 0, bank / 4, bank % 4, 0);
          3: stim.cand[0][0] = make_cand(other, 0, bank / 4, bank % 4, 0);
          default: ;
        endcase
        stim.cand[0][1] = make_cand(cls, 3, bank / 4, bank % 4, 3);
        run_cycle(stim);
        helper_pass = helper == 1 || helper == 3 ||
            (helper == 2 && col_permit(allow, emer_allow, emergency, 1));
        n = (helper_pass && helper != 3) ? 2 : 1;
        if (helper != 0)
          expect_outcome($sformatf("%s helper %0d permit %0d", cls.name(), helper, permits), 0, 0,
                         helper_pass ? OUT_PASS : OUT_THROTTLE);
        expect_outcome($sformatf("%s helper %0d permit %0d", cls.name(), helper, permits), 0, 1,
                       col_permit(allow, emer_allow, emergency, n) ? OUT_PASS : OUT_THROTTLE);
        bank = (bank + 1) % NUM_BANKS;
      end
    end
  end
endtask

// COLUMN EXEMPTION
task automatic test_col_exempt();
  stim_t stim;
  stim = empty_stim();
  close_throttles(stim);
  stim.emergency = 1'b1;
  stim.col_exempt[0][1] = 1'b1;
  stim.col_exempt[1][0] = 1'b1;
  stim.cand[0][0] = make_cand(CLS_RD, 1, 0, 0, 0);
  stim.cand[0][1] = make_cand(CLS_ACT, 1, 0, 1, 2);
  stim.cand[0][2] = make_cand(CLS_WR, 1, 0, 2, 4);
  stim.cand[1][0] = make_cand(CLS_RD, 1, 0, 0, 0);
  stim.cand[1][1] = make_cand(CLS_WR, 0, 7, 3, 2);
  run_cycle(stim);
  expect_offer("col exempt", 0, OUT_PASS, OUT_THROTTLE, OUT_PASS, OUT_NONE);
  expect_lane("col exempt", 0, 0, 0, 1);
  expect_lane("col exempt", 0, 1, 2, 1);
  expect_offer("col exempt other rank", 1, OUT_THROTTLE, OUT_PASS, OUT_NONE, OUT_NONE);
  expect_lane("col exempt other rank", 1, 0, 1, 1);
  expect_true(
      "col exempt charged",
      seen.charged[0][1] == 3'b110 && seen.withheld[0][1] == 3'b001 && seen.stalled[0] == 4'b0010,
      "charged and withheld of rank 1");
  idle(HOLD_OFFERS);
endtask

// EXEMPT CLASSES UNDER A CLOSED THROTTLE
task automatic test_exempt_classes();
  cmd_class_e classes[12] = '{
      CLS_PRE_PB,
      CLS_PRE_SB,
      CLS_PRE_AB,
      CLS_REF_AB,
      CLS_REF_SB,
      CLS_RFM_AB,
      CLS_RFM_SB,
      CLS_MODE,
      CLS_PDE,
      CLS_SRE,
      CLS_EXIT,
      CLS_UNKNOWN
  };
  foreach (classes[i]) begin
    stim_t stim;
    stim = empty_stim();
    close_throttles(stim);
    stim.emergency  = i[0];
    stim.cand[0][0] = make_cand(CLS_RD, 0, 0, 0, 0);
    stim.cand[0][1] = make_cand(CLS_ACT, 1, 0, 0, 2);
    stim.cand[0][2] = make_cand(classes[i], 2, 1, 1, 4);
    stim.cand[0][3] = make_cand(CLS_WR, 3, 0, 0, 5);
    stim.cand[1][1] = make_cand(classes[i], 3, 2, 3, 7);
    run_cycle(stim);
    expect_offer($sformatf("exempt %s", classes[i].name()), 0, OUT_THROTTLE, OUT_THROTTLE, OUT_PASS,
                 OUT_THROTTLE);
    expect_lane($sformatf("exempt %s", classes[i].name()), 0, 0, 2, 1);
    expect_outcome($sformatf("exempt %s", classes[i].name()), 1, 1, OUT_PASS);
    expect_lane($sformatf("exempt %s", classes[i].name()), 1, 0, 1, 1);
    expect_true("exempt charged",
                seen.charged[0][2] == '0 && seen.withheld[0] == 12'h80A && seen.offered[0] == '1,
                "charged, withheld and offered of subchannel 0");
    idle(HOLD_OFFERS);
  end
endtask

// STARVATION GUARD
// Cycle j after reset (j = 1 first) ticks when j is a multiple of E. A throttle in cycle j0
// sets age 1, the third tick after j0 makes it 4, and the next offer is forced. The offers come
// at most E cycles apart, so no tick finds the bank unoffered.
task automatic test_starvation();
  int unsigned lengths[3] = '{4, 5, 8};
  foreach (lengths[i]) begin
    for (int phase = 0; phase < int'(lengths[i]) + 1; phase++) begin
      for (int spacing = 4; spacing <= 5 && spacing <= int'(lengths[i]); spacing++) begin
        int unsigned epoch;
        int unsigned first;
        int unsigned third_tick;
        bit          forced;
        stim_t       stim;
        epoch = lengths[i];
        base.starve_bound = BOUND_W'(epoch * 4 + phase % 4);
        reset_block(1 + phase % 2);
        idle(phase);
        first = after_reset + 1;
        third_tick = (first / epoch + 3) * epoch;
        forced = 0;
        for (int attempt = 0; attempt < 12 && !forced; attempt++) begin
          int unsigned now;
          now  = after_reset + 1;
          stim = empty_stim();
          close_throttles(stim);
          stim.cand[0][0] = make_cand(CLS_RD, 1, 6, 2, 0);
          stim.cand[1][0] = make_cand(CLS_ACT, 2, 3, 1, 0);
          run_cycle(stim);
          forced = now > third_tick;
          expect_outcome($sformatf("starve E %0d phase %0d j %0d", epoch, phase, now), 0, 0,
                         forced ? OUT_PASS_FORCED : OUT_THROTTLE);
          expect_outcome($sformatf("starve E %0d phase %0d j %0d", epoch, phase, now), 1, 0,
                         forced ? OUT_PASS_FORCED : OUT_THROTTLE);
          if (forced) begin
            expect_lane("forced lane", 0, 0, 0, 0, 1);
            expect_true("forced charged", seen.charged[0][1] == 3'b010 && seen.stalled[0] == '0,
                        "forced read charged, not stalled");
          end
          idle(HOLD_OFFERS);
          // Exempt passes and passes to other banks leave the age alone
          if (spacing == 5) begin
            stim = empty_stim();
            stim.cand[0][0] = make_cand(CLS_PRE_PB, 1, 6, 2, 0);
            stim.cand[0][1] = make_cand(CLS_RD, 1, 6, 3, 2);
            stim.cand[1][0] = make_cand(CLS_ACT, 2, 3, 2, 0);
            run_cycle(stim);
            expect_offer("starve side passes", 0, OUT_PASS, OUT_PASS, OUT_NONE, OUT_NONE);
          end
        end
        expect_true("starve forced", forced, $sformatf("E %0d phase %0d never forced", epoch, phase
                    ));

        // The age restarts after a forced pass
        stim = empty_stim();
        close_throttles(stim);
        stim.cand[0][0] = make_cand(CLS_RD, 1, 6, 2, 0);
        run_cycle(stim);
        expect_outcome("starve restart", 0, 0, OUT_THROTTLE);
        idle(HOLD_OFFERS);
      end
    end
  end

  // Legality is never overridden: an expired bank still gets TIMING and RAA
  base.starve_bound = 16'd16;
  reset_block(1);
  begin
    stim_t       stim;
    int unsigned third_tick;
    stim = empty_stim();
    close_throttles(stim);
    stim.cand[1][0] = make_cand(CLS_ACT, 3, 4, 0, 2);
    third_tick = ((after_reset + 1) / 4 + 3) * 4;
    while (after_reset + 1 <= third_tick) begin
      run_cycle(stim);
      expect_outcome("expire", 1, 0, OUT_THROTTLE);
      idle(HOLD_OFFERS);
    end
    stim.act_block[1][3][16] = 1'b1;
    run_cycle(stim);
    expect_outcome("expired raa", 1, 0, OUT_RAA);
    idle(HOLD_OFFERS);
    stim.act_block = '0;
    stim.first_slot[1][3][4] = FIRST_SLOT_W'(3);
    run_cycle(stim);
    expect_outcome("expired timing", 1, 0, OUT_TIMING);
    idle(HOLD_OFFERS);
    stim.first_slot = '0;
    run_cycle(stim);
    expect_outcome("expired forced", 1, 0, OUT_PASS_FORCED);
    idle(HOLD_OFFERS);
  end
  base.starve_bound = BOUND_QUIET;
  reset_block(1);
endtask

// AGE RESTART
// An age goes back to 0 at a tick when no candidate covered the bank since the tick before.
task automatic test_starve_restart();
  stim_t throttled;
  throttled = empty_stim();
  close_throttles(throttled);
  throttled.cand[0][2] = make_cand(CLS_RD, 3, 2, 1, 4);

  // No two ticks in a row find the bank offered, so it never expires: E = 1 with an offer every
  // four cycles, and E = 4 with an offer every nine
  for (int epoch = 1; epoch <= 4; epoch += 3) begin
    base.starve_bound = BOUND_W'(4 * epoch);
    reset_block(1);
    for (int attempt = 0; attempt < 10; attempt++) begin
      run_cycle(throttled);
      expect_outcome($sformatf("restart E %0d attempt %0d", epoch, attempt), 0, 2, OUT_THROTTLE);
      idle(HOLD_OFFERS + ((epoch == 4) ? 5 : 0));
    end
  end

  // With E = 4 the bank is left alone for three epochs after its first throttle. A precharge of
  // the bank every four cycles keeps the age rising, and the read is forced on its return.
  // Without it the age restarts and the read is throttled again.
  for (int keep = 0; keep < 2; keep++) begin
    stim_t       precharge;
    int unsigned third_tick;
    string       tag;
    tag = keep ? "restart kept by a precharge" : "restart after a gap";
    base.starve_bound = 16'd16;
    reset_block(1);
    third_tick = ((after_reset + 1) / 4 + 3) * 4;
    run_cycle(throttled);
    expect_outcome(tag, 0, 2, OUT_THROTTLE);
    idle(HOLD_OFFERS);
    precharge = empty_stim();
    precharge.cand[0][0] = make_cand(CLS_PRE_PB, 3, 2, 1, 1);
    while (after_reset + 1 <= third_tick) begin
      if (keep) begin
        run_cycle(precharge);
        expect_outcome(tag, 0, 0, OUT_PASS);
      end else begin
        idle(1);
      end
      idle(HOLD_OFFERS);
    end
    run_cycle(throttled);
    expect_outcome(tag, 0, 2, keep ? OUT_PASS_FORCED : OUT_THROTTLE);
    idle(HOLD_OFFERS);
  end

  // A held candidate counts as an offer
  base.starve_bound = 16'd16;
  reset_block(1);
  begin
    int unsigned third_tick;
    stim_t       held;
    held = empty_stim();
    held.cand[0][1] = make_cand(CLS_PRE_SB, 3, 0, 1, 6);
    third_tick = ((after_reset + 1) / 4 + 3) * 4;
    run_cycle(throttled);
    expect_outcome("restart held", 0, 2, OUT_THROTTLE);
    idle(1);
    while (after_reset + 1 <= third_tick) begin
      run_cycle(held);
      expect_outcome("restart held", 0, 1, OUT_HELD);
      idle(1);
    end
    // The last held offer holds the bank for three more offers, and the read comes right after
    idle(HOLD_OFFERS - 1);
    run_cycle(throttled);
    expect_outcome("restart held forced", 0, 2, OUT_PASS_FORCED);
    idle(HOLD_OFFERS);
  end
  base.starve_bound = BOUND_QUIET;
  reset_block(1);
endtask

// STARVE_BOUND CHANGED MID-RUN
// A shorter epoch applies from the next tick, and a counter already past the new length ticks
// at once, so the bank expires within three new epochs and one replay.
task automatic test_bound_change();
  int unsigned change;
  bit          forced;
  base.starve_bound = 16'd400;
  reset_block(1);
  idle(30);
  forced = 0;
  for (int attempt = 0; attempt < 20 && !forced; attempt++) begin
    stim_t stim;
    if (attempt == 2) begin
      base.starve_bound = 16'd20;
      change = after_reset + 1;
    end
    stim = empty_stim();
    close_throttles(stim);
    stim.cand[0][2] = make_cand(CLS_WR, 0, 0, 0, 1);
    run_cycle(stim);
    forced = seen.outcome[0][2] == OUT_PASS_FORCED;
    if (attempt < 2) expect_outcome("bound long", 0, 2, OUT_THROTTLE);
    idle(HOLD_OFFERS);
  end
  expect_true("bound change", forced && after_reset - change <= 4 * 5 + 4, $sformatf(
              "forced %b %0d cycles after the change", forced, after_reset - change));
  base.starve_bound = BOUND_QUIET;
  reset_block(1);
endtask

// RESET IN MID-TRAFFIC
task automatic test_reset();
  stim_t stim;
  for (int repetition = 0; repetition < 4; repetition++) begin
    int low_cycles;
    low_cycles = 1 + repetition % 3;
    for (int i = 0; i < 40; i++) begin
      stim = random_stim(30);
      run_cycle(stim);
    end
    // The tap still shows the last offer in the first reset cycle
    stim = random_stim(0);
    stim.rst_n = 1'b0;
    run_cycle(stim);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++)
      expect_outcome("in reset", s, c, stim.cand[s][c].valid ? OUT_RESET : OUT_NONE);
    end
    expect_true("in reset",
                seen.accept == '0 && seen.phy_valid == '0 && seen.phy_ca0 == '0 && seen.lane == '0,
                "registered outputs and lanes during reset");
    stim = empty_stim();
    stim.rst_n = 1'b0;
    repeat (low_cycles - 1) begin
      run_cycle(stim);
      expect_true("in reset", seen.accept == '0 && seen.phy_valid == '0, "outputs during reset");
    end
    idle(2);
    expect_true("after reset", seen.accept == '0 && seen.phy_valid == '0, "outputs after reset");
    // Offers 1 to 3 are left out whole and arm holds
    for (int offer = 1; offer <= RESET_OFFERS; offer++) begin
      stim = random_stim(0);
      stim.cand[0][0] = make_cand(CLS_RD, 0, offer, 0, 0);
      stim.cand[0][1] = '0;
      stim.cand[0][2] = '0;
      stim.cand[0][3] = '0;
      run_cycle(stim);
      expect_true("after reset", seen.accept == '0 && seen.phy_valid == '0, "outputs after reset");
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int c = 0; c < NUM_CAND; c++)
        expect_outcome($sformatf("reset offer %0d", offer), s, c,
                       stim.cand[s][c].valid ? OUT_RESET : OUT_NONE);
      end
      expect_true("reset offer lanes", seen.lane == '0 && seen.charged == '0,
                  "lanes of reset offers");
    end
    stim = empty_stim();
    stim.cand[0][0] = make_cand(CLS_WR, 0, 3, 0, 0);
    stim.cand[0][1] = make_cand(CLS_WR, 0, 1, 0, 2);
    stim.cand[0][2] = make_cand(CLS_WR, 0, 5, 0, 4);
    run_cycle(stim);
    expect_offer("offer 4", 0, OUT_HELD, OUT_HELD, OUT_PASS, OUT_NONE);
    expect_true("offer 4", seen.accept == '0, "responses of reset offers");
    stim = empty_stim();
    stim.cand[0][0] = make_cand(CLS_RD, 0, 1, 0, 0);
    run_cycle(stim);
    expect_outcome("offer 5", 0, 0, OUT_HELD);
    stim = empty_stim();
    stim.cand[0][0] = make_cand(CLS_RD, 0, 2, 0, 0);
    run_cycle(stim);
    expect_outcome("offer 6", 0, 0, OUT_PASS);
    idle(HOLD_OFFERS);
  end
endtask

// Energy credit permit: every other permit open, so only the credit refuses
task automatic test_credit_permit();
  for (int credit = 0; credit < 2; credit++) begin
    stim_t    stim;
    outcome_e metered;
    string    tag;
    tag = $sformatf("credit %0d", credit);
    metered = credit ? OUT_PASS : OUT_THROTTLE;

    // Activate outside and under the minimum share, read and urgent read
    stim = empty_stim();
    stim.credit_ok = credit[0];
    stim.min_share_ok[0][1] = 1'b1;
    stim.col_exempt[1][1] = 1'b1;
    stim.cand[0][0] = make_cand(CLS_ACT, 0, 2, 1, 0);
    stim.cand[0][1] = make_cand(CLS_ACT, 1, 2, 1, 2);
    stim.cand[1][0] = make_cand(CLS_RD, 0, 5, 0, 0);
    stim.cand[1][1] = make_cand(CLS_RD, 1, 5, 0, 2);
    run_cycle(stim);
    expect_offer({tag, " activates"}, 0, metered, OUT_PASS, OUT_NONE, OUT_NONE);
    expect_offer({tag, " reads"}, 1, metered, OUT_PASS, OUT_NONE, OUT_NONE);
    expect_lane({tag, " urgent read"}, 1, credit, 1, 1);
    expect_true({tag, " credit_out"},
                seen.credit_out[0] == {3'b000, !credit[0]} &&
                seen.credit_out[1] == {3'b000, !credit[0]} && seen.other_out == '0,
                $sformatf("credit_out %b other_out %b", seen.credit_out, seen.other_out));
    expect_true({tag, " stalled"},
                seen.stalled[0] == {3'b000, !credit[0]} && seen.stalled[1] == {3'b000, !credit[0]} &&
                seen.withheld[0][0] == (credit[0] ? 3'b000 : 3'b001) &&
                seen.withheld[1][0] == (credit[0] ? 3'b000 : 3'b010),
                "a closed credit is an ordinary throttle leave-out");
    idle(HOLD_OFFERS);

    // Write and refresh, then a write and an activate that another throttle refuses as well
    stim = empty_stim();
    stim.credit_ok = credit[0];
    stim.wr_allow[1] = '0;
    stim.rank_ok[1][2] = 1'b0;
    stim.cand[0][0] = make_cand(CLS_WR, 2, 3, 3, 0);
    stim.cand[0][1] = make_cand(CLS_REF_AB, 3, 0, 0, 2);
    stim.cand[1][0] = make_cand(CLS_WR, 0, 6, 2, 0);
    stim.cand[1][1] = make_cand(CLS_ACT, 2, 6, 1, 2);
    run_cycle(stim);
    expect_offer({tag, " write"}, 0, metered, OUT_PASS, OUT_NONE, OUT_NONE);
    expect_offer({tag, " both throttles"}, 1, OUT_THROTTLE, OUT_THROTTLE, OUT_NONE, OUT_NONE);
    expect_true({tag, " sorted leave-outs"},
                seen.credit_out[0] == {3'b000, !credit[0]} &&
                seen.credit_out[1] == {2'b00, !credit[0], !credit[0]} &&
                seen.other_out[0] == '0 && seen.other_out[1] == 4'b0011,
                $sformatf("credit_out %b other_out %b", seen.credit_out, seen.other_out));
    idle(HOLD_OFFERS);

    // An activate under the minimum share that the emergency permit refuses is not the credit's
    stim = empty_stim();
    stim.credit_ok = credit[0];
    stim.emergency = 1'b1;
    stim.min_share_ok[0][3] = 1'b1;
    stim.emer_rank_ok[0][3] = 1'b0;
    stim.cand[0][0] = make_cand(CLS_ACT, 3, 7, 3, 0);
    run_cycle(stim);
    expect_outcome({tag, " emergency minimum share"}, 0, 0, OUT_THROTTLE);
    expect_true({tag, " emergency minimum share sorted"},
                seen.credit_out[0] == '0 && seen.other_out[0] == 4'b0001, $sformatf(
                "credit_out %b other_out %b", seen.credit_out, seen.other_out));
    idle(HOLD_OFFERS);
  end
endtask

// TENANT PERMITS
function automatic cand_t tenant_act(int tenant, int rank, int bg, int ba, int slot);
  cand_t cand;
  cand = make_cand(CLS_ACT, rank, bg, ba, slot);
  cand.tenant = TENANT_W'(tenant);
  return cand;
endfunction

function automatic outcome_e outcome_of(byte code);
  case (code)
    "P": return OUT_PASS;
    "F": return OUT_PASS_FORCED;
    "T": return OUT_THROTTLE;
    "W": return OUT_WIDTH;
    "R": return OUT_TIMING;
    "H": return OUT_HELD;
    default: return OUT_NONE;
  endcase
endfunction

// Outcomes of candidates 0 to 3 written as a string, one letter each ("-" no candidate)
function automatic void expect_codes(string tag, int s, string codes);
  for (int c = 0; c < NUM_CAND; c++) expect_outcome(tag, s, c, outcome_of(codes[c]));
endfunction

function automatic void expect_sorted(string tag, int s, logic [NUM_CAND-1:0] tenant_out,
                                      logic [NUM_CAND-1:0] split_out,
                                      logic [NUM_CAND-1:0] other_out,
                                      logic [NUM_CAND-1:0] credit_out);
  expect_true(tag,
              seen.tenant_out[s] == tenant_out && seen.split_out[s] == split_out &&
              seen.other_out[s] == other_out && seen.credit_out[s] == credit_out,
              $sformatf(
              "subchannel %0d tenant_out %b split_out %b other_out %b credit_out %b, expected %b %b %b %b",
              s,
              seen.tenant_out[s],
              seen.split_out[s],
              seen.other_out[s],
              seen.credit_out[s],
              tenant_out,
              split_out,
              other_out,
              credit_out
              ));
endfunction

// One, two and three activates of a tenant under tenant permits of 0, 1 and 2. Subchannel 1 has
// the permit 2 - a, so each subchannel reads its own.
task automatic test_tenant_permits();
  // [permit][activates - 1]
  string codes[3][3] = '{
      '{"T---", "TT--", "TTT-"},
      '{"P---", "PT--", "PTT-"},
      '{"P---", "PP--", "PPW-"}
  };
  for (int allow = 0; allow <= 2; allow++) begin
    for (int acts = 1; acts <= 3; acts++) begin
      stim_t stim;
      string tag;
      tag = $sformatf("tenant permit %0d with %0d activates", allow, acts);
      stim = empty_stim();
      stim.tenant_allow[0][3] = ALLOW_W'(allow);
      stim.tenant_allow[1][3] = ALLOW_W'(2 - allow);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int c = 0; c < acts; c++) stim.cand[s][c] = tenant_act(3, c, 2 * c, c, 2 * c);
      end
      run_cycle(stim);
      expect_codes(tag, 0, codes[allow][acts-1]);
      expect_codes(tag, 1, codes[2-allow][acts-1]);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        logic [NUM_CAND-1:0] refused;
        for (int c = 0; c < NUM_CAND; c++) refused[c] = seen.outcome[s][c] == OUT_THROTTLE;
        expect_sorted(tag, s, refused, refused, refused, '0);
      end
      idle(HOLD_OFFERS);
    end
  end

  // Two tenants in one offer count apart, and a read between them counts for neither
  begin
    stim_t stim;
    stim = empty_stim();
    stim.tenant_allow[0][1] = 2'd1;
    stim.tenant_allow[0][2] = 2'd1;
    stim.cand[0][0] = tenant_act(1, 0, 0, 0, 0);
    stim.cand[0][1] = tenant_act(1, 1, 1, 0, 2);
    stim.cand[0][2] = tenant_act(2, 2, 2, 0, 4);
    stim.tenant_allow[1][1] = 2'd1;
    stim.cand[1][0] = make_cand(CLS_RD, 3, 3, 0, 0);
    stim.cand[1][0].tenant = 3'd1;
    stim.cand[1][1] = tenant_act(1, 0, 0, 0, 2);
    run_cycle(stim);
    expect_codes("two tenants", 0, "PTP-");
    expect_sorted("two tenants", 0, 4'b0010, 4'b0010, 4'b0010, '0);
    expect_codes("read first", 1, "PP--");
    expect_lane("two tenants", 0, 0, 0);
    expect_lane("two tenants", 0, 1, 2);
    expect_true("lane tenants", seen.lane[0][0].tenant == 3'd1 && seen.lane[0][1].tenant == 3'd2
                && seen.lane[1][1].tenant == 3'd1, "tenant fields of the lanes");
    idle(HOLD_OFFERS);
  end

  // An activate left out by another throttle does not count in m
  begin
    stim_t stim;
    stim = empty_stim();
    stim.tenant_allow[0][4] = 2'd1;
    stim.rank_ok[0][0] = 1'b0;
    stim.cand[0][0] = tenant_act(4, 0, 5, 1, 0);
    stim.cand[0][1] = tenant_act(4, 1, 5, 1, 2);
    stim.cand[0][2] = tenant_act(4, 2, 5, 1, 4);
    run_cycle(stim);
    expect_codes("m counts passes", 0, "TPT-");
    expect_sorted("m counts passes", 0, 4'b0100, 4'b0100, 4'b0101, '0);
    idle(HOLD_OFFERS);
  end

  // Same rank: the second activate is TIMING after a pass, and judged by its permit after a
  // tenant leave-out
  begin
    stim_t stim;
    for (int allow = 0; allow <= 1; allow++) begin
      stim = empty_stim();
      stim.tenant_allow[1][5] = ALLOW_W'(allow);
      stim.cand[1][0] = tenant_act(5, 2, 0, 3, 0);
      stim.cand[1][1] = tenant_act(5, 2, 4, 3, 3);
      run_cycle(stim);
      expect_codes($sformatf("same rank permit %0d", allow), 1, allow ? "PR--" : "TT--");
      expect_sorted($sformatf("same rank permit %0d", allow), 1, allow ? 4'b0000 : 4'b0011,
                    allow ? 4'b0000 : 4'b0011, allow ? 4'b0000 : 4'b0011, '0);
      idle(HOLD_OFFERS);
    end
  end

  // Width comes before the tenant permit
  begin
    stim_t stim;
    stim = empty_stim();
    stim.tenant_allow[0] = '0;
    stim.cand[0][0] = make_cand(CLS_RD, 0, 0, 0, 0);
    stim.cand[0][1] = make_cand(CLS_PRE_PB, 1, 0, 0, 2);
    stim.cand[0][2] = tenant_act(6, 2, 1, 1, 4);
    run_cycle(stim);
    expect_codes("width before tenant", 0, "PPW-");
    expect_sorted("width before tenant", 0, '0, '0, '0, '0);
    idle(HOLD_OFFERS);
  end

  // The minimum share passes a tenant withhold, and its pass counts in m
  begin
    stim_t stim;
    stim = empty_stim();
    stim.tenant_allow[0][6] = 2'd1;
    stim.tenant_allow[1][6] = 2'd0;
    stim.min_share_ok[0][1] = 1'b1;
    stim.min_share_ok[1][0] = 1'b1;
    stim.min_share_ok[1][1] = 1'b1;
    stim.cand[0][0] = tenant_act(6, 1, 3, 2, 0);
    stim.cand[0][1] = tenant_act(6, 0, 3, 3, 2);
    stim.cand[1][0] = tenant_act(6, 0, 6, 2, 0);
    stim.cand[1][1] = tenant_act(6, 1, 6, 3, 2);
    run_cycle(stim);
    expect_codes("minimum share then tenant", 0, "PT--");
    expect_sorted("minimum share then tenant", 0, 4'b0010, 4'b0010, 4'b0010, '0);
    expect_codes("minimum share over a zero permit", 1, "PP--");
    expect_lane("minimum share over a zero permit", 1, 0, 0);
    expect_lane("minimum share over a zero permit", 1, 1, 1);
    idle(HOLD_OFFERS);
  end
endtask

// Sorting of activate leave-outs: tenant_out, split_out, other_out and credit_out
typedef struct {
  string    name;
  bit       rank_ok;
  bit       min_share_ok;
  int       chan_allow;
  int       tenant_allow;
  bit       credit_ok;
  bit       emergency;
  bit       emer_rank_ok;
  outcome_e outcome;
  bit       tenant_out;
  bit       split_out;
  bit       other_out;
  bit       credit_out;
} sort_row_t;

task automatic test_tenant_sorting();
  sort_row_t rows[9] = '{
      '{"tenant alone", 1, 0, 2, 0, 1, 0, 1, OUT_THROTTLE, 1, 1, 1, 0},
      '{"channel alone", 1, 0, 0, 2, 1, 0, 1, OUT_THROTTLE, 0, 1, 1, 0},
      '{"rank alone", 0, 0, 2, 2, 1, 0, 1, OUT_THROTTLE, 0, 0, 1, 0},
      '{"credit alone", 1, 0, 2, 2, 0, 0, 1, OUT_THROTTLE, 0, 0, 0, 1},
      '{"credit and tenant", 1, 0, 2, 0, 0, 0, 1, OUT_THROTTLE, 1, 1, 1, 1},
      '{"channel and tenant", 1, 0, 0, 0, 1, 0, 1, OUT_THROTTLE, 1, 1, 1, 0},
      '{"emergency and tenant", 1, 0, 2, 0, 1, 1, 0, OUT_THROTTLE, 1, 0, 1, 0},
      '{"minimum share, emergency", 1, 1, 0, 0, 0, 1, 0, OUT_THROTTLE, 0, 0, 1, 0},
      '{"minimum share", 0, 1, 0, 0, 0, 0, 1, OUT_PASS, 0, 0, 0, 0}
  };
  foreach (rows[i]) begin
    stim_t stim;
    stim = empty_stim();
    stim.rank_ok[0][2]      = rows[i].rank_ok;
    stim.min_share_ok[0][2] = rows[i].min_share_ok;
    stim.chan_allow[0]      = ALLOW_W'(rows[i].chan_allow);
    stim.tenant_allow[0][7] = ALLOW_W'(rows[i].tenant_allow);
    stim.credit_ok          = rows[i].credit_ok;
    stim.emergency          = rows[i].emergency;
    stim.emer_rank_ok[0][2] = rows[i].emer_rank_ok;
    stim.cand[0][1]         = tenant_act(7, 2, 4, 0, 3);
    run_cycle(stim);
    expect_outcome(rows[i].name, 0, 1, rows[i].outcome);
    expect_sorted(rows[i].name, 0, {2'b00, rows[i].tenant_out, 1'b0},
                  {2'b00, rows[i].split_out, 1'b0}, {2'b00, rows[i].other_out, 1'b0},
                  {2'b00, rows[i].credit_out, 1'b0});
    idle(HOLD_OFFERS);
  end

  // The second activate meets a channel share of one (n = 2) with its tenant permit at 2
  begin
    stim_t stim;
    stim = empty_stim();
    stim.chan_allow[1] = 2'd1;
    stim.cand[1][0] = tenant_act(0, 0, 0, 0, 0);
    stim.cand[1][1] = tenant_act(0, 1, 0, 0, 2);
    run_cycle(stim);
    expect_codes("channel share of one", 1, "PT--");
    expect_sorted("channel share of one", 1, 4'b0000, 4'b0010, 4'b0010, '0);
    idle(HOLD_OFFERS);
  end
endtask

// A tenant withhold holds its scope for three offers and stalls its rank like any throttle
task automatic test_tenant_holds();
  stim_t stim;
  stim_t retry;
  retry = empty_stim();
  retry.cand[1][2] = tenant_act(2, 3, 7, 1, 5);
  stim = retry;
  stim.tenant_allow[1][2] = '0;
  stim.cand[1][0] = make_cand(CLS_RD, 3, 6, 1, 0);
  stim.cand[1][0].tenant = 3'd2;
  run_cycle(stim);
  expect_codes("tenant hold arm", 1, "P-T-");
  expect_true("tenant hold stall", seen.stalled[1] == 4'b1000 && seen.withheld[1][3] == 3'b001 &&
              seen.charged[1][3] == 3'b010, "stalled, withheld and charged of rank 3");
  stim = empty_stim();
  stim.cand[1][0] = make_cand(CLS_PRE_PB, 3, 7, 1, 0);
  run_cycle(stim);
  expect_codes("tenant hold", 1, "H---");
  idle(HOLD_OFFERS - 1);
  stim = empty_stim();
  stim.cand[1][0] = make_cand(CLS_RD, 3, 7, 1, 1);
  run_cycle(stim);
  expect_codes("tenant hold renewed", 1, "H---");
  idle(HOLD_OFFERS);
  run_cycle(retry);
  expect_codes("tenant hold expired", 1, "--P-");
  idle(HOLD_OFFERS);
endtask

// The starvation guard forces an activate that its tenant permit withholds, and the forced pass
// counts in m for a later activate of the tenant
task automatic test_tenant_override();
  stim_t       stim;
  int unsigned third_tick;
  base.starve_bound = 16'd16;
  reset_block(1);
  // With E = 4 and an offer every four cycles the age is 4 after the third tick
  stim = empty_stim();
  stim.tenant_allow[1][7] = '0;
  stim.cand[1][0] = tenant_act(7, 3, 4, 0, 2);
  third_tick = ((after_reset + 1) / 4 + 3) * 4;
  while (after_reset + 1 <= third_tick) begin
    run_cycle(stim);
    expect_codes("tenant age start", 1, "T---");
    expect_sorted("tenant age start", 1, 4'b0001, 4'b0001, 4'b0001, '0);
    idle(HOLD_OFFERS);
  end
  stim.tenant_allow[1][7] = 2'd1;
  stim.rank_ok[1][3] = 1'b0;
  stim.cand[1][1] = tenant_act(7, 2, 5, 0, 4);
  run_cycle(stim);
  expect_codes("tenant forced", 1, "FT--");
  expect_lane("tenant forced", 1, 0, 0, 0, 1);
  expect_sorted("tenant forced", 1, 4'b0010, 4'b0010, 4'b0010, '0);
  expect_true("tenant forced lane", seen.lane[1][0].tenant == 3'd7, "tenant of the forced lane");
  idle(HOLD_OFFERS);
  base.starve_bound = BOUND_QUIET;
  reset_block(1);
endtask

// STEERING
// One activate of tenant 7 to rank 2, bank 16, under the permits of a row
typedef struct {
  string    name;
  bit       hot;
  bit       steer_permit;
  bit       min_share_ok;
  bit       rank_ok;
  int       chan_allow;
  int       tenant_allow;
  bit       credit_ok;
  bit       emergency;
  bit       emer_rank_ok;
  outcome_e outcome;
  bit       other_out;
  bit       split_out;
  bit       split_clear;
  bit       steered;
  bit       hot_pass;
} steer_row_t;

function automatic void expect_steering(string tag, int s, int c, int rank, bit other_out,
                                        bit split_out, bit split_clear, bit steered, bit hot_pass);
  expect_true(tag,
              seen.other_out[s][c] == other_out && seen.split_out[s][c] == split_out &&
              seen.split_clear[s][c] == split_clear && seen.steered[s][rank] == steered &&
              seen.hot_pass[s][rank] == hot_pass,
              $sformatf(
              "other_out %b split_out %b split_clear %b steered %b hot_pass %b, expected %b %b %b %b %b",
              seen.other_out[s][c],
              seen.split_out[s][c],
              seen.split_clear[s][c],
              seen.steered[s][rank],
              seen.hot_pass[s][rank],
              other_out,
              split_out,
              split_clear,
              steered,
              hot_pass
              ));
endfunction

task automatic test_steering();
  steer_row_t rows[13] = '{
      '{"cold bank, permit 0", 0, 0, 0, 1, 2, 2, 1, 0, 1, OUT_PASS, 0, 0, 0, 0, 0},
      '{"hot bank, permit 1", 1, 1, 0, 1, 2, 2, 1, 0, 1, OUT_PASS, 0, 0, 0, 0, 1},
      '{"hot bank, permit 0", 1, 0, 0, 1, 2, 2, 1, 0, 1, OUT_THROTTLE, 1, 0, 1, 1, 0},
      '{"hot bank, minimum share", 1, 0, 1, 0, 0, 0, 0, 0, 1, OUT_PASS, 0, 0, 0, 0, 1},
      '{"steering and channel", 1, 0, 0, 1, 0, 2, 1, 0, 1, OUT_THROTTLE, 1, 0, 1, 1, 0},
      '{"steering and tenant", 1, 0, 0, 1, 2, 0, 1, 0, 1, OUT_THROTTLE, 1, 0, 1, 1, 0},
      '{"permit 1 and channel", 1, 1, 0, 1, 0, 2, 1, 0, 1, OUT_THROTTLE, 1, 1, 0, 0, 0},
      '{"permit 1 and tenant", 1, 1, 0, 1, 2, 0, 1, 0, 1, OUT_THROTTLE, 1, 1, 0, 0, 0},
      '{"steering and credit", 1, 0, 0, 1, 2, 2, 0, 0, 1, OUT_THROTTLE, 1, 0, 1, 1, 0},
      '{"credit alone", 1, 1, 0, 1, 2, 2, 0, 0, 1, OUT_THROTTLE, 0, 0, 0, 0, 0},
      '{"rank and channel", 0, 1, 0, 0, 0, 2, 1, 0, 1, OUT_THROTTLE, 1, 0, 1, 0, 0},
      '{"emergency, minimum share", 1, 0, 1, 1, 2, 2, 1, 1, 0, OUT_THROTTLE, 1, 0, 1, 0, 0},
      '{"emergency and channel", 0, 1, 0, 1, 0, 2, 1, 1, 0, OUT_THROTTLE, 1, 0, 1, 0, 0}
  };
  foreach (rows[i]) begin
    stim_t stim;
    stim = empty_stim();
    stim.hot[0][2][16]      = rows[i].hot;
    stim.hot[0][2][17]      = 1'b1;
    stim.steer_permit[0][2] = rows[i].steer_permit;
    stim.min_share_ok[0][2] = rows[i].min_share_ok;
    stim.rank_ok[0][2]      = rows[i].rank_ok;
    stim.chan_allow[0]      = ALLOW_W'(rows[i].chan_allow);
    stim.tenant_allow[0][7] = ALLOW_W'(rows[i].tenant_allow);
    stim.credit_ok          = rows[i].credit_ok;
    stim.emergency          = rows[i].emergency;
    stim.emer_rank_ok[0][2] = rows[i].emer_rank_ok;
    stim.cand[0][1]         = tenant_act(7, 2, 4, 0, 3);
    // A read of a hot bank is never steered, only the energy credit can refuse it here
    stim.cand[1][0]         = make_cand(CLS_RD, 2, 4, 1, 0);
    stim.hot[1][2][17]      = 1'b1;
    stim.steer_permit[1][2] = 1'b0;
    run_cycle(stim);
    expect_outcome(rows[i].name, 0, 1, rows[i].outcome);
    expect_steering(rows[i].name, 0, 1, 2, rows[i].other_out, rows[i].split_out,
                    rows[i].split_clear, rows[i].steered, rows[i].hot_pass);
    expect_outcome({rows[i].name, ", hot read"}, 1, 0,
                   rows[i].credit_ok ? OUT_PASS : OUT_THROTTLE);
    expect_true({rows[i].name, ", hot read"}, seen.hot_pass[1] == '0 && seen.steered[1] == '0,
                "a read sets no steering output");
    idle(HOLD_OFFERS);
  end

  // The second activate meets n = 2: a subchannel share of one is a rank-side refusal, a channel
  // share of one a channel-wide one
  for (int side = 0; side < 2; side++) begin
    stim_t stim;
    string tag;
    tag = side ? "channel share of one" : "subchannel share of one";
    stim = empty_stim();
    if (side) stim.chan_allow[1] = 2'd1;
    else stim.subch_allow[1] = 2'd1;
    stim.cand[1][0] = tenant_act(0, 0, 0, 0, 0);
    stim.cand[1][1] = tenant_act(1, 1, 0, 0, 2);
    run_cycle(stim);
    expect_codes(tag, 1, "PT--");
    expect_steering(tag, 1, 1, 1, 1, side, !side, 0, 0);
    idle(HOLD_OFFERS);
  end

  // TIMING and RAA clear the flag, WIDTH and HELD do not
  begin
    stim_t stim;
    stim = empty_stim();
    stim.first_slot[0][0][1] = FIRST_SLOT_W'(NUM_SLOTS);
    stim.act_block[0][1][8]  = 1'b1;
    stim.cand[0][0] = make_cand(CLS_ACT, 0, 1, 0, 0);
    stim.cand[0][1] = make_cand(CLS_ACT, 1, 2, 0, 2);
    stim.cand[0][2] = make_cand(CLS_ACT, 2, 3, 0, 4);
    stim.cand[1][0] = make_cand(CLS_PRE_PB, 0, 0, 0, 0);
    stim.cand[1][1] = make_cand(CLS_ACT, 1, 0, 0, 2);
    stim.cand[1][2] = make_cand(CLS_ACT, 2, 0, 0, 4);
    stim.cand[1][3] = make_cand(CLS_ACT, 3, 0, 0, 6);
    run_cycle(stim);
    expect_offer("legal leave-outs", 0, OUT_TIMING, OUT_RAA, OUT_PASS, OUT_NONE);
    expect_offer("width", 1, OUT_PASS, OUT_PASS, OUT_WIDTH, OUT_WIDTH);
    expect_true("legal leave-outs", seen.split_clear[0] == 4'b0011 && seen.split_clear[1] == '0,
                $sformatf("split_clear %b", seen.split_clear));
    stim = empty_stim();
    stim.cand[0][0] = make_cand(CLS_ACT, 0, 1, 0, 0);
    run_cycle(stim);
    expect_outcome("held", 0, 0, OUT_HELD);
    expect_true("held", seen.split_clear[0] == '0, $sformatf("split_clear %b", seen.split_clear));
    idle(HOLD_OFFERS);
  end

  // The starvation guard passes a steered activate, and the pass is a hot pass
  begin
    stim_t       stim;
    int unsigned third_tick;
    base.starve_bound = 16'd16;
    reset_block(1);
    stim = empty_stim();
    stim.hot[1][3][5] = 1'b1;
    stim.steer_permit[1] = '0;
    stim.cand[1][2] = make_cand(CLS_ACT, 3, 1, 1, 5);
    third_tick = ((after_reset + 1) / 4 + 3) * 4;
    while (after_reset + 1 <= third_tick) begin
      run_cycle(stim);
      expect_outcome("steered age", 1, 2, OUT_THROTTLE);
      expect_steering("steered age", 1, 2, 3, 1, 0, 1, 1, 0);
      idle(HOLD_OFFERS);
    end
    run_cycle(stim);
    expect_outcome("steered forced", 1, 2, OUT_PASS_FORCED);
    expect_steering("steered forced", 1, 2, 3, 0, 0, 0, 0, 1);
    idle(HOLD_OFFERS);
    base.starve_bound = BOUND_QUIET;
    reset_block(1);
  end
endtask
