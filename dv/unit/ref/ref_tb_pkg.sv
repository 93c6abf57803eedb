// Stimulus, directed cases and output comparison of the refresh guard unit testbench.
`include "tq_tb_idle.svh"

package ref_tb_pkg;
  import tq_pkg::*;
  import ref_guard_model_pkg::*;
  import tq_tb_pkg::*;

  localparam int RANDOM_CYCLES = 60_000;

  // Drives the guard one cycle at a time and compares every output with the model
  class ref_tb;
    virtual ref_tb_if   tb_vif;
    virtual tq_cfg_if   cfg_vif;
    virtual tq_issue_if issue_vif;
    virtual tq_telem_if telem_vif;
    virtual tq_rh_if    rh_vif;
    virtual tq_ref_if   ref_vif;

    function new(virtual ref_tb_if tb_vif, virtual tq_cfg_if cfg_vif,
                 virtual tq_issue_if issue_vif, virtual tq_telem_if telem_vif,
                 virtual tq_rh_if rh_vif, virtual tq_ref_if ref_vif);
      this.tb_vif    = tb_vif;
      this.cfg_vif   = cfg_vif;
      this.issue_vif = issue_vif;
      this.telem_vif = telem_vif;
      this.rh_vif    = rh_vif;
      this.ref_vif   = ref_vif;
      model          = new();
    endfunction

    // TESTBENCH STATE
    ref_guard_model model;
    int unsigned    seed;
    longint         cycle;
    int unsigned    checks;
    int unsigned    mismatches;
    int unsigned    tb_errors;
    string          scenario;

    // Things the random run must reach, counted from the model
    int unsigned seen_block_rise;
    int unsigned seen_block_after_act;
    int unsigned seen_set_paid;
    int unsigned seen_timeout;
    int unsigned seen_urgent;
    int unsigned seen_sr_exit;
    int unsigned seen_reset;
    int unsigned seen_commit;
    int unsigned seen_hot_rise;
    int unsigned seen_hot_fall;
    int unsigned seen_hot_change;
    int unsigned seen_reach;
    int unsigned seen_reach_many;  // more than one bank rose in the cycle

    // Inputs of the next cycle, applied together at the falling edge
    issue_t                            lanes     [SUBCHANNELS][LANES];
    bit                                last_act  [SUBCHANNELS][RANKS][BANKS];  // passed last cycle
    bit                                stalls    [SUBCHANNELS][RANKS];
    cfg_t                              cfg_next;
    int                                hot_next;  // RH_HOT in force, from the steering unit
    logic [NUM_DIMMS-1:0]              lost_next;
    logic [NUM_DIMMS-1:0][TEMP_W-1:0]  raw_next;

    function bit chance(int percent);
      return below(100) < percent;
    endfunction

    // CONFIGURATION
    task set_ref(int trefi, int postpone, int pullin, int timeout);
      cfg_next.trefi          = TREFI_W'(trefi);
      cfg_next.postpone_limit = REF_LIMIT_W'(postpone);
      cfg_next.pullin_limit   = REF_LIMIT_W'(pullin);
      cfg_next.pullin_timeout = TIMEOUT_W'(timeout);
    endtask

    task set_raa(int raaimt, int raammt, int ref_dec);
      cfg_next.raaimt      = RAA_W'(raaimt);
      cfg_next.raammt      = RAA_W'(raammt);
      cfg_next.raa_ref_dec = RAA_W'(ref_dec);
    endtask

    task reset_config();
      cfg_next = '0;
      set_ref(1248, 4, 4, 256);
      set_raa(32, 96, 32);
      cfg_next.temp_high = TEMP_W'(16'h0550);
      hot_next = RESET_RH_HOT;
    endtask

    // Often near the counts the run reaches, sometimes anywhere in 1..511
    task random_hot();
      hot_next = chance(30) ? 1 + below(511) : 1 + below(int'(cfg_next.raammt) + 20);
      if (hot_next > 511) hot_next = 511;
      seen_hot_change++;
    endtask

    // Sanitized values only, as the register block would commit them
    task random_config();
      int raaimt;
      int raammt;
      set_ref(64 + below(chance(20) ? 2000 : 300), 1 + below(8), below(9),
              1 + below(chance(30) ? 40 : 400));
      raaimt = 1 + below(chance(50) ? 20 : 200);
      raammt = raaimt + below(chance(50) ? 20 : 120);
      set_raa(raaimt, raammt, below(raammt + 1));
      cfg_next.temp_high = TEMP_W'('h400 + below('h300));
    endtask

    // LANES
    task clear_lanes();
      for (int s = 0; s < SUBCHANNELS; s++) begin
        for (int l = 0; l < LANES; l++) lanes[s][l] = '0;
        for (int r = 0; r < RANKS; r++) stalls[s][r] = 0;
      end
    endtask

    task put(int s, int l, cmd_class_e cls, int r, int bg = 0, int ba = 0);
      lanes[s][l].valid = 1'b1;
      lanes[s][l].cls   = cls;
      lanes[s][l].rank  = RANK_W'(r);
      lanes[s][l].bg    = BG_W'(bg);
      lanes[s][l].ba    = BA_W'(ba);
      lanes[s][l].slot  = SLOT_W'(below(NUM_SLOTS));
      lanes[s][l].index = CAND_W'(l);
    endtask

    task set_temperature(bit lost0, bit lost1, int raw0, int raw1);
      lost_next   = {lost1, lost0};
      raw_next[0] = TEMP_W'(raw0);
      raw_next[1] = TEMP_W'(raw1);
    endtask

    // COMPARE
    // ref_if in this cycle against the model's view, forced to 0 while rst_n is low
    task compare();
      for (int s = 0; s < SUBCHANNELS; s++) begin
        for (int r = 0; r < RANKS; r++) begin
          bit expect_urgent = tb_vif.rst_n && model.view.urgent[s][r];
          bit expect_pullin = tb_vif.rst_n && model.view.pullin[s][r];
          bit expect_exempt = tb_vif.rst_n && model.view.col_exempt[s][r];
          bit expect_rfm = tb_vif.rst_n && model.view.rfm_req[s][r];
          bit expect_reach = tb_vif.rst_n && model.view.mmt_reach[s][r];
          logic [BANK_W-1:0] expect_bank;
          logic [NUM_BANKS-1:0] expect_block;
          logic [NUM_BANKS-1:0] expect_hot;
          expect_bank = tb_vif.rst_n ? BANK_W'(model.view.mmt_bank[s][r]) : '0;
          for (int b = 0; b < BANKS; b++) begin
            expect_block[b] = tb_vif.rst_n && model.view.act_block[s][r][b];
            expect_hot[b] = tb_vif.rst_n && model.view.hot[s][r][b];
          end
          checks++;
          if (ref_vif.urgent[s][r] !== expect_urgent || ref_vif.pullin[s][r] !== expect_pullin ||
              ref_vif.col_exempt[s][r] !== expect_exempt || ref_vif.rfm_req[s][r] !== expect_rfm ||
              ref_vif.act_block[s][r] !== expect_block || ref_vif.hot[s][r] !== expect_hot ||
              ref_vif.mmt_reach[s][r] !== expect_reach || ref_vif.mmt_bank[s][r] !== expect_bank) begin
            if (report(mismatches))
              $display("MISMATCH %s cycle %0d s%0d r%0d: urgent %b/%b pullin %b/%b exempt %b/%b rfm %b/%b block %h/%h hot %h/%h reach %b/%b bank %0d/%0d (dut/model) debt %0d",
                       scenario, cycle, s, r, ref_vif.urgent[s][r], expect_urgent,
                       ref_vif.pullin[s][r], expect_pullin, ref_vif.col_exempt[s][r], expect_exempt,
                       ref_vif.rfm_req[s][r], expect_rfm, ref_vif.act_block[s][r], expect_block,
                       ref_vif.hot[s][r], expect_hot, ref_vif.mmt_reach[s][r], expect_reach,
                       ref_vif.mmt_bank[s][r], expect_bank, model.debt[s][r]);
          end
        end
      end
    endtask

    // CYCLE
    // Outputs are checked just before the inputs of the next cycle are applied
    task cycle_end(bit reset_now = 1'b0, bit commit = 1'b0);
      bit released;
      @(negedge tb_vif.clk);
      compare();
      cycle++;

      released = !tb_vif.rst_n && !reset_now;
      tb_vif.rst_n = !reset_now;
      cfg_vif.cfg = cfg_next;
      cfg_vif.commit = commit;
      rh_vif.hot_level = RAA_W'(hot_next);
      telem_vif.temp_lost = lost_next;
      telem_vif.temp_raw = raw_next;
      if (commit) seen_commit++;
      for (int s = 0; s < SUBCHANNELS; s++) begin
        for (int l = 0; l < LANES; l++) issue_vif.lane[s][l] = lanes[s][l];
        for (int r = 0; r < RANKS; r++) issue_vif.stalled[s][r] = stalls[s][r];
      end

      // The other units sample the reset values once rst_n rises, before the first edge that
      // loads the flops, and the compare at the falling edge comes only after that edge.
      if (released) begin
        #1;
        compare();
      end

      if (reset_now) begin
        model.reset();
        seen_reset++;
      end else begin
        bit before_block[SUBCHANNELS][RANKS][BANKS];
        bit before_hot[SUBCHANNELS][RANKS][BANKS];
        bit before_sr[SUBCHANNELS][RANKS];
        bit before_request[SUBCHANNELS][RANKS];
        before_block = model.view.act_block;
        before_hot = model.view.hot;
        before_sr = model.self_refresh;
        before_request = model.request;
        model.step(cfg_next, hot_next, lanes, stalls, lost_next, raw_next);
        for (int s = 0; s < SUBCHANNELS; s++) begin
          for (int r = 0; r < RANKS; r++) begin
            int rising = 0;
            for (int b = 0; b < BANKS; b++) begin
              if (!before_block[s][r][b] && model.view.act_block[s][r][b]) begin
                rising++;
                seen_block_rise++;
                if (last_act[s][r][b]) seen_block_after_act++;
              end
              if (!before_hot[s][r][b] && model.view.hot[s][r][b]) seen_hot_rise++;
              if (before_hot[s][r][b] && !model.view.hot[s][r][b]) seen_hot_fall++;
            end
            if (model.view.mmt_reach[s][r]) seen_reach++;
            if (rising > 1) seen_reach_many++;
            if (model.paid[s][r] > 0 && !(lanes[s][0].valid && lanes[s][0].cls == CLS_REF_AB &&
                                          int'(lanes[s][0].rank) == r) &&
                !(lanes[s][1].valid && lanes[s][1].cls == CLS_REF_AB && int'(lanes[s][1].rank) == r))
              seen_set_paid++;
            if (before_request[s][r] && !model.request[s][r] && model.paid[s][r] == 0) seen_timeout++;
            if (model.view.urgent[s][r]) seen_urgent++;
            if (before_sr[s][r] && !model.self_refresh[s][r]) seen_sr_exit++;
          end
        end
      end

      // A block that rises in the next step follows an activate of this cycle
      for (int s = 0; s < SUBCHANNELS; s++) begin
        for (int r = 0; r < RANKS; r++) begin
          for (int b = 0; b < BANKS; b++) last_act[s][r][b] = 0;
        end
        for (int l = 0; l < LANES; l++) begin
          if (!reset_now && lanes[s][l].valid && lanes[s][l].cls == CLS_ACT)
            last_act[s][lanes[s][l].rank][4*int'(lanes[s][l].bg)+int'(lanes[s][l].ba)] = 1;
        end
      end
    endtask

    task idle(int cycles);
      repeat (cycles) begin
        clear_lanes();
        cycle_end();
      end
    endtask

    task do_reset(int cycles = 3);
      clear_lanes();
      repeat (cycles) cycle_end(1'b1);
    endtask

    // DIRECTED CASES
    // Each case states its own aim and fails when the model shows it was not reached.
    task expect_true(bit condition, string what);
      if (!condition) begin
        tb_errors++;
        $display("ERROR %s cycle %0d: %s", scenario, cycle, what);
      end
    endtask

    task case_reset_state();
      scenario = "reset_state";
      reset_config();
      do_reset(4);
      // First cycle with rst_n high: compared by cycle_end before anything passes
      idle(1);
      expect_true(model.view.urgent[0][0] && model.view.act_block[1][3][31] &&
                  model.view.rfm_req[1][2] && model.view.hot[0][1][5] && !model.view.mmt_reach[0][0],
                  "reset state is not urgent, blocked, hot and requesting RFM");
      // Reset again in mid traffic, including a live config away from the reset values
      random_config();
      idle(5);
      do_reset(1);
      idle(2);
    endtask

    task case_set_completion();
      scenario = "set_completion";
      reset_config();
      set_ref(5000, 8, 4, 256);
      do_reset();
      // BA 0, 1, 2, then an REFab that discards them and pays one
      clear_lanes(); put(0, 0, CLS_REF_SB, 1, 0, 0); put(0, 1, CLS_REF_SB, 1, 3, 1); cycle_end();
      clear_lanes(); put(0, 0, CLS_REF_SB, 1, 2, 2); cycle_end();
      expect_true(model.debt[0][1] == 4, "partial set paid");
      clear_lanes(); put(0, 0, CLS_REF_AB, 1); cycle_end();
      expect_true(model.debt[0][1] == 3, "REFab did not pay");
      // BA 3 alone no longer completes the old set, a repeat BA pays nothing
      clear_lanes(); put(0, 0, CLS_REF_SB, 1, 1, 3); cycle_end();
      clear_lanes(); put(0, 0, CLS_REF_SB, 1, 4, 3); cycle_end();
      clear_lanes(); put(0, 0, CLS_REF_SB, 1, 0, 0); put(0, 1, CLS_REF_SB, 1, 0, 1); cycle_end();
      expect_true(model.debt[0][1] == 3, "set paid before BA 2");
      clear_lanes(); put(0, 1, CLS_REF_SB, 1, 7, 2); cycle_end();
      expect_true(model.debt[0][1] == 2, "completed set did not pay");
      // RFM pays nothing
      clear_lanes(); put(1, 0, CLS_RFM_AB, 2); put(1, 1, CLS_RFM_SB, 3, 0, 1); cycle_end();
      expect_true(model.debt[1][2] == 4 && model.debt[1][3] == 4, "RFM paid debt");
      // Two REFsb completing a set in one cycle, then REFab and REFsb in one cycle (lane order)
      clear_lanes(); put(1, 0, CLS_REF_SB, 0, 0, 0); put(1, 1, CLS_REF_SB, 0, 0, 1); cycle_end();
      clear_lanes(); put(1, 0, CLS_REF_SB, 0, 0, 2); put(1, 1, CLS_REF_SB, 0, 0, 3); cycle_end();
      expect_true(model.debt[1][0] == 3, "two REFsb did not complete the set");
      clear_lanes(); put(1, 0, CLS_REF_SB, 0, 0, 0); cycle_end();
      clear_lanes(); put(1, 0, CLS_REF_AB, 0); put(1, 1, CLS_REF_SB, 0, 0, 1); cycle_end();
      expect_true(model.debt[1][0] == 2, "REFab with REFsb in lane 1");
      // Pay down to the floor and past it
      repeat (10) begin
        clear_lanes(); put(0, 0, CLS_REF_AB, 2); cycle_end();
      end
      expect_true(model.debt[0][2] == -4, "debt not held at -PULLIN");
      idle(2);
    endtask

    task case_pullin_timeout();
      scenario = "pullin_timeout";
      reset_config();
      set_ref(400, 8, 4, 20);
      set_temperature(0, 0, 0, 0);
      do_reset();
      // Pay two refreshes so the debt is 2, then stall until the time-out
      clear_lanes(); put(0, 0, CLS_REF_AB, 0); cycle_end();
      clear_lanes(); put(0, 0, CLS_REF_AB, 0); cycle_end();
      repeat (5) begin
        clear_lanes(); stalls[0][0] = 1; cycle_end();
      end
      // A raised request below POSTPONE is a hint and exempts nothing
      expect_true(model.request[0][0] && !model.view.urgent[0][0], "pull-in not raised by the stall");
      expect_true(!model.view.col_exempt[0][0], "pull-in request exempted reads and writes");
      repeat (25) begin
        clear_lanes(); stalls[0][0] = 1; cycle_end();
      end
      expect_true(model.locked[0][0] && !model.request[0][0], "pull-in did not time out");
      // Stalls keep it down until the next tick
      while (!model.ticked[0][0]) begin
        clear_lanes(); stalls[0][0] = 1; cycle_end();
      end
      clear_lanes(); stalls[0][0] = 1; cycle_end();
      expect_true(model.request[0][0], "pull-in not raised again after the tick");
      // A refresh drops it, and a stall in the same cycle does not keep it
      clear_lanes(); put(0, 0, CLS_REF_AB, 0); stalls[0][0] = 1; cycle_end();
      expect_true(!model.request[0][0], "refresh did not drop the pull-in request");
      // No debt, no request
      repeat (4) begin
        clear_lanes(); put(0, 0, CLS_REF_AB, 0); cycle_end();
      end
      clear_lanes(); stalls[0][0] = 1; cycle_end();
      expect_true(!model.request[0][0], "pull-in raised with no debt");
      idle(2);
    endtask

    task case_urgent_no_timeout();
      scenario = "urgent_no_timeout";
      reset_config();
      set_ref(64, 4, 4, 8);
      do_reset();
      // Reset leaves every rank urgent. Stall far past the time-out, then pay.
      repeat (200) begin
        clear_lanes(); stalls[1][2] = 1; cycle_end();
      end
      expect_true(model.view.col_exempt[1][2] && model.view.urgent[1][2], "urgent exemption lost");
      while (model.debt[1][2] >= 4) begin
        clear_lanes(); put(1, 0, CLS_REF_AB, 2); cycle_end();
      end
      expect_true(!model.view.urgent[1][2], "urgent kept after the refresh");
      // Tick and refresh in one cycle at POSTPONE - 1
      while (!(model.debt[1][2] == 3 && model.timer[1][2] == 63)) begin
        clear_lanes();
        if (model.debt[1][2] > 3) put(1, 0, CLS_REF_AB, 2);
        cycle_end();
      end
      clear_lanes(); put(1, 0, CLS_REF_AB, 2); cycle_end();
      expect_true(model.ticked[1][2] && model.debt[1][2] == 3, "tick and refresh did not cancel");
      idle(2);
    endtask

    task case_self_refresh();
      scenario = "self_refresh";
      reset_config();
      set_ref(100, 8, 4, 50);
      do_reset();
      // Lower the counts of rank 3, then sleep
      clear_lanes(); put(0, 0, CLS_REF_AB, 3); cycle_end();
      clear_lanes(); put(0, 0, CLS_ACT, 3, 5, 2); cycle_end();
      clear_lanes(); put(0, 0, CLS_SRE, 3); cycle_end();
      idle(500);
      expect_true(model.debt[0][3] == 3 && model.raa[0][3][22] == 65, "state changed in self-refresh");
      // A power-down exit of another rank does not touch its timer
      clear_lanes(); put(0, 0, CLS_EXIT, 2); cycle_end();
      clear_lanes(); put(0, 0, CLS_EXIT, 3); cycle_end();
      expect_true(!model.self_refresh[0][3] && model.timer[0][3] == 0, "exit not taken");
      idle(99);
      expect_true(!model.ticked[0][3], "tick after exit before t + I");
      idle(1);
      expect_true(model.ticked[0][3], "first tick after exit not at t + I");
      // SRE and a tick in one cycle
      while (model.timer[0][3] != 99) idle(1);
      clear_lanes(); put(0, 1, CLS_SRE, 3); cycle_end();
      expect_true(model.ticked[0][3] && model.self_refresh[0][3], "SRE with a tick");
      idle(20);
      clear_lanes(); put(0, 0, CLS_EXIT, 3); cycle_end();
      idle(5);
    endtask

    task case_raammt_same_cycle();
      scenario = "raammt_same_cycle";
      reset_config();
      set_raa(10, 20, 5);
      do_reset();
      // 96 falls to 0 after ten RFMab, then 19 activates to bank 9 (BG 2, BA 1)
      repeat (10) begin
        clear_lanes(); put(1, 0, CLS_RFM_AB, 1); cycle_end();
      end
      repeat (19) begin
        clear_lanes(); put(1, 0, CLS_ACT, 1, 2, 1); cycle_end();
      end
      expect_true(!model.view.act_block[1][1][9] && model.view.rfm_req[1][1], "count 19 blocked");
      // The flags follow the count one cycle late
      clear_lanes(); put(1, 1, CLS_ACT, 1, 2, 1); put(1, 0, CLS_PRE_AB, 0); cycle_end();
      expect_true(!model.view.act_block[1][1][9], "activate at RAAMMT - 1 blocked at once");
      idle(1);
      expect_true(model.view.act_block[1][1][9] && model.view.mmt_reach[1][1] &&
                  model.view.mmt_bank[1][1] == 9, "activate at RAAMMT - 1 did not block");
      // An REFsb of another BA leaves it blocked, RFMsb of BA 1 unblocks, REFsb of BA 1 ends RFM
      clear_lanes(); put(1, 0, CLS_REF_SB, 1, 0, 2); cycle_end();
      expect_true(model.view.act_block[1][1][9] && !model.view.mmt_reach[1][1],
                  "REFsb of another BA unblocked");
      clear_lanes(); put(1, 0, CLS_RFM_SB, 1, 0, 1); cycle_end();
      expect_true(model.view.act_block[1][1][9], "RFMsb unblocked at once");
      clear_lanes(); put(1, 0, CLS_REF_SB, 1, 3, 1); cycle_end();
      expect_true(!model.view.act_block[1][1][9] && model.view.rfm_req[1][1], "RFMsb did not unblock");
      idle(1);
      expect_true(!model.view.rfm_req[1][1], "REFsb did not end the RFM request");
      // Activate and a refresh on one bank in one cycle: the activate wins
      clear_lanes(); put(1, 0, CLS_ACT, 1, 2, 1); put(1, 1, CLS_REF_AB, 1); cycle_end();
      expect_true(model.raa[1][1][9] == 6, "activate did not win over the refresh");
      // Lowering RAAMMT blocks at once, raising it unblocks with no refresh
      set_raa(5, 6, 5);
      idle(1);
      expect_true(model.view.act_block[1][1][9], "lower RAAMMT did not block");
      set_raa(10, 30, 5);
      idle(1);
      // Saturation at 511
      set_raa(300, 511, 5);
      repeat (520) begin
        clear_lanes(); put(1, 0, CLS_ACT, 1, 2, 1); cycle_end();
      end
      expect_true(model.raa[1][1][9] == 511 && model.view.act_block[1][1][9], "count did not saturate");
      idle(2);
    endtask

    task case_hot_banks();
      scenario = "hot_banks";
      reset_config();
      set_raa(40, 60, 8);
      hot_next = 30;
      do_reset();
      // Clear BA 1 to 3 of subchannel 0 rank 2, so the banks of BA 0 stay blocked at 96
      repeat (3) begin
        clear_lanes(); put(0, 0, CLS_RFM_SB, 2, 0, 1); put(0, 1, CLS_RFM_SB, 2, 0, 2); cycle_end();
        clear_lanes(); put(0, 0, CLS_RFM_SB, 2, 0, 3); cycle_end();
      end
      idle(1);
      expect_true(model.view.act_block[0][2][0] && !model.view.hot[0][2][13] &&
                  model.raa[0][2][13] == 0, "banks of BA 1 to 3 not cleared");
      // Bank 13 hot one cycle after its count reaches RH_HOT
      repeat (30) begin
        clear_lanes(); put(0, 0, CLS_ACT, 2, 3, 1); cycle_end();
      end
      expect_true(!model.view.hot[0][2][13], "bank hot before its count reached RH_HOT");
      idle(1);
      expect_true(model.view.hot[0][2][13] && !model.view.hot[0][2][14], "bank not hot at RH_HOT");
      // A change of RH_HOT applies from the next cycle
      hot_next = 31;
      idle(1);
      expect_true(!model.view.hot[0][2][13], "raised RH_HOT kept the bank hot");
      hot_next = 30;
      idle(1);
      expect_true(model.view.hot[0][2][13], "lowered RH_HOT did not make the bank hot");
      // Banks 7 and 22 to 26, then a lower RAAMMT blocks three banks in one cycle
      repeat (26) begin
        clear_lanes(); put(0, 0, CLS_ACT, 2, 1, 3); put(0, 1, CLS_ACT, 2, 5, 2); cycle_end();
      end
      idle(1);
      set_raa(20, 25, 8);
      idle(1);
      expect_true(model.view.mmt_reach[0][2] && model.view.mmt_bank[0][2] == 7 &&
                  model.view.act_block[0][2][13] && model.view.act_block[0][2][22],
                  "three banks rising did not give the lowest");
      idle(1);
      expect_true(!model.view.mmt_reach[0][2], "reach pulse longer than one cycle");
      // A raised RAAMMT unblocks them, and one more activate raises the pulse one cycle late
      set_raa(20, 31, 8);
      idle(1);
      clear_lanes(); put(0, 1, CLS_ACT, 2, 3, 1); cycle_end();
      expect_true(!model.view.mmt_reach[0][2], "reach pulse not one cycle late");
      idle(1);
      expect_true(model.view.mmt_reach[0][2] && model.view.mmt_bank[0][2] == 13,
                  "activate to RAAMMT did not raise the pulse");
      // Refresh management cools the bank one cycle late
      clear_lanes(); put(0, 0, CLS_RFM_SB, 2, 0, 1); cycle_end();
      expect_true(model.view.hot[0][2][13], "bank cooled at once");
      idle(1);
      expect_true(!model.view.hot[0][2][13] && !model.view.act_block[0][2][13],
                  "refresh management did not cool the bank");
      // Extremes of RH_HOT
      hot_next = 511;
      idle(1);
      expect_true(!model.view.hot[0][2][0], "count 96 hot at RH_HOT 511");
      hot_next = 1;
      idle(1);
      expect_true(model.view.hot[0][2][13] && !model.view.hot[0][2][14], "RH_HOT 1");
      idle(2);
    endtask

    task case_hot_interval();
      scenario = "hot_interval";
      reset_config();
      set_ref(200, 8, 8, 256);
      cfg_next.temp_high = TEMP_W'(16'h0550);
      set_temperature(1, 0, 'h100, 'h550);
      do_reset();
      // DIMM 0 lost: ticks every 100. DIMM 1 at TEMP_HIGH: cool, every 200.
      idle(100);
      expect_true(model.debt[0][0] == 5 && model.debt[1][1] == 5 && model.debt[0][2] == 4,
                  "interval of a lost or cool DIMM");
      // Above TEMP_HIGH, and a negative reading below it
      set_temperature(0, 0, -256, 'h551);
      idle(101);
      expect_true(model.debt[0][2] == 6, "hot DIMM 1 did not tick at once and every 100");
      // Lower TREFI below a running timer: tick at once
      set_ref(64, 8, 8, 256);
      idle(1);
      expect_true(model.ticked[0][0], "lower TREFI did not tick at once");
      // Debt ceiling
      idle(64 * 12);
      expect_true(model.debt[1][3] == 15, "debt did not stop at 15");
      idle(2);
    endtask

    // RANDOM TRAFFIC
    task random_lanes(int focus_rank, int focus_bank);
      clear_lanes();
      for (int s = 0; s < SUBCHANNELS; s++) begin
        int count;
        int used_rank;
        count = chance(30) ? 0 : 1 + below(2);
        used_rank = -1;
        for (int l = 0; l < count; l++) begin
          int pick = below(100);
          int r = chance(50) ? focus_rank : below(RANKS);
          int bg = chance(60) ? focus_bank / 4 : below(NUM_BG);
          int ba = chance(60) ? focus_bank % 4 : below(BANKS_PER_BG);
          // Mostly distinct ranks per offer, sometimes overlapping scopes on purpose
          if (r == used_rank && !chance(10)) r = (r + 1) % RANKS;
          used_rank = r;
          if (pick < 50) put(s, l, CLS_ACT, r, bg, ba);
          else if (pick < 58) put(s, l, CLS_REF_AB, r);
          else if (pick < 70) put(s, l, CLS_REF_SB, r, bg, ba);
          else if (pick < 73) put(s, l, CLS_RFM_AB, r);
          else if (pick < 77) put(s, l, CLS_RFM_SB, r, bg, ba);
          else if (pick < 79) put(s, l, CLS_SRE, r);
          else if (pick < 83) put(s, l, CLS_EXIT, r);
          else if (pick < 90) put(s, l, CLS_RD, r, bg, ba);
          else if (pick < 95) put(s, l, CLS_WR, r, bg, ba);
          else if (pick < 97) put(s, l, CLS_PRE_AB, r);
          else put(s, l, CLS_PDE, r);
        end
        for (int r = 0; r < RANKS; r++) stalls[s][r] = chance(25);
      end
    endtask

    task run_random(int cycles);
      int focus_rank = 0;
      int focus_bank = 0;
      scenario = "random";
      reset_config();
      random_config();
      set_temperature(1, 1, 0, 0);
      random_hot();
      do_reset();
      for (int n = 0; n < cycles; n++) begin
        bit commit;
        if (chance(2)) begin
          focus_rank = below(RANKS);
          focus_bank = below(BANKS);
        end
        commit = chance(1) && chance(20);
        if (commit) random_config();
        if (chance(1)) random_hot();
        if (chance(1)) set_temperature(chance(40), chance(40), 'h400 + below('h300),
                                       chance(10) ? -256 : 'h400 + below('h300));
        if (chance(1) && chance(3)) begin
          do_reset(1 + below(4));
          continue;
        end
        random_lanes(focus_rank, focus_bank);
        cycle_end(1'b0, commit);
      end
      idle(2);
    endtask

    // RUN
    task run();
      tb_vif.rst_n = 1'b0;
      `TQ_TB_IDLE_CFG(cfg_vif)
      `TQ_TB_IDLE_ISSUE(issue_vif)
      `TQ_TB_IDLE_TELEM(telem_vif)
      cycle = 0;
      set_temperature(1, 1, 0, 0);
      reset_config();
      clear_lanes();

      case_reset_state();
      case_set_completion();
      case_pullin_timeout();
      case_urgent_no_timeout();
      case_self_refresh();
      case_raammt_same_cycle();
      case_hot_banks();
      case_hot_interval();
      run_random(RANDOM_CYCLES);

      expect_true(seen_block_rise > 0 && seen_block_after_act > 0,
                  "random run never blocked a bank");
      expect_true(seen_set_paid > 0, "no same-bank set completed");
      expect_true(seen_timeout > 0, "no pull-in time-out");
      expect_true(seen_urgent > 0 && seen_sr_exit > 0 && seen_reset > 1 && seen_commit > 0,
                  "random run missed urgent, self-refresh exit, reset or commit");
      expect_true(seen_hot_rise > 0 && seen_hot_fall > 0 && seen_hot_change > 10,
                  "random run never heated or cooled a bank, or kept RH_HOT");
      expect_true(seen_reach > 0 && seen_reach_many > 0, "random run raised no reach pulse");
    endtask

    function string summary();
      return $sformatf(
          "seed=%0d cycles=%0d checks=%0d blocks=%0d after_act=%0d reach=%0d reach_many=%0d hot_rise=%0d hot_fall=%0d hot_levels=%0d sets=%0d timeouts=%0d urgent=%0d sr_exits=%0d resets=%0d commits=%0d",
          seed, cycle, checks, seen_block_rise, seen_block_after_act, seen_reach, seen_reach_many,
          seen_hot_rise, seen_hot_fall, seen_hot_change, seen_set_paid, seen_timeout, seen_urgent,
          seen_sr_exit, seen_reset, seen_commit);
    endfunction
  endclass
endpackage
