// Unit testbench of tq_thermal and tq_energy_est against therm_ref_pkg.
module tb_therm;
  import tq_pkg::*;
  import therm_ref_pkg::*;
  import tq_tb_pkg::*;

  localparam int RANDOM_CYCLES = 60_000;
  localparam int SATURATE_CYCLES = 4_200_000;  // past 2^40 pJ of four lanes of 65535 pJ
  localparam int FAIL_LIMIT = 200;
  localparam longint TWO_TO_32 = longint'(1) << 32;

  logic clk;
  logic rst_n;
  logic emergency_pin;

  tq_cfg_if cfg_if ();
  tq_telem_if telem_if ();
  tq_issue_if issue_if ();
  tq_therm_if therm_if ();
  tq_energy_if energy_if ();

  tq_thermal u_thermal (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if.unit),
      .telem_if    (telem_if.unit),
      .issue_if    (issue_if.unit),
      .emergency_in(emergency_pin),
      .therm_if    (therm_if.thermal)
  );

  tq_energy_est u_energy (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if.unit),
      .issue_if (issue_if.unit),
      .energy_if(energy_if.energy)
  );

  tq_tb_clock u_clock (.clk(clk));

  // TESTBENCH STATE
  therm_ref    model;
  stimulus_t   now;
  int unsigned seed;
  longint      cycle;
  int unsigned checks;
  int unsigned mismatches;
  int unsigned hand_errors;
  int          period_left;
  int          period_length;

  // Events that a passing run must have seen. A filter of one cycle rejects no pulse.
  int unsigned qualified     [4];
  int unsigned rejected      [4];
  int unsigned multi_rise;
  int unsigned multi_fall;
  int unsigned lost_steps;
  int unsigned pd_rises;
  int unsigned pd_drops;
  int unsigned estimates;
  int unsigned cmd_changes;
  int unsigned saturated;
  int unsigned close_periods;

  // CONFIGURATION
  task automatic default_cfg();
    now.cfg                 = '0;
    now.cfg.emer_filter     = 2'd1;
    now.cfg.therm_up[0]     = 16'h0500;
    now.cfg.therm_up[1]     = 16'h0550;
    now.cfg.therm_up[2]     = 16'h05A0;
    now.cfg.therm_up[3]     = 16'h05F0;
    now.cfg.therm_hyst      = 16'h0020;
    now.cfg.therm_safe_step = 3'd4;
    now.cfg.pd_idle         = 16'd512;
    now.cfg.est_period      = 20'd16384;
    now.cfg.est_recip       = 32'd262144;
    now.cfg.ew_act          = 16'd2000;
    now.cfg.ew_rd           = 16'd1200;
    now.cfg.ew_wr           = 16'd1400;
    now.cfg.ew_ref_ab       = 16'd40000;
    now.cfg.ew_ref_sb       = 16'd6000;
    now.cfg.bg_active       = 16'd600;
    now.cfg.bg_pd           = 16'd250;
    now.cfg.bg_sr           = 16'd60;
  endtask

  task automatic set_period(int length);
    period_length      = length;
    period_left        = length;
    now.cfg.est_period = PERIOD_W'(length);
    now.cfg.est_recip  = RECIP_W'(TWO_TO_32 / longint'(length));
  endtask

  task automatic clear_inputs();
    now.period_end = 0;
    foreach (now.temp_valid[d]) now.temp_valid[d] = 0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) now.offered[s][r] = 0;
      for (int l = 0; l < NUM_PASS; l++) now.lane[s][l] = '0;
    end
  endtask

  task automatic put_lane(int s, int l, cmd_class_e cls, int r);
    now.lane[s][l]       = '0;
    now.lane[s][l].valid = 1'b1;
    now.lane[s][l].cls   = cls;
    now.lane[s][l].rank  = RANK_W'(r);
    now.lane[s][l].bg    = BG_W'($urandom);
    now.lane[s][l].ba    = BA_W'($urandom);
    now.lane[s][l].slot  = SLOT_W'($urandom);
    now.lane[s][l].index = CAND_W'(l);
    now.offered[s][r]    = 1'b1;
  endtask

  task automatic drive();
    emergency_pin       = now.pin;
    cfg_if.cfg          = now.cfg;
    cfg_if.period_end   = now.period_end;
    cfg_if.commit       = 1'b0;
    cfg_if.bucket_end   = 1'b0;
    cfg_if.window_end   = 1'b0;
    cfg_if.bucket       = '0;
    telem_if.pwr_valid  = 1'b0;
    telem_if.pwr_mw     = '0;
    telem_if.pwr_src    = SRC_NONE;
    telem_if.src_switch = 1'b0;
    telem_if.temp_raw   = '0;
    telem_if.pt_reject  = '0;
    telem_if.tt_reject  = '0;
    telem_if.fallback   = 1'b0;
    for (int d = 0; d < NUM_DIMMS; d++) begin
      telem_if.temp_valid[d] = now.temp_valid[d];
      telem_if.temp[d]       = TEMP_W'(now.temp[d]);
      telem_if.temp_lost[d]  = now.temp_lost[d];
    end
    issue_if.outcome  = '0;
    issue_if.stalled  = '0;
    issue_if.withheld = '0;
    issue_if.charged  = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) issue_if.offered[s][r] = now.offered[s][r];
      for (int l = 0; l < NUM_PASS; l++) issue_if.lane[s][l] = now.lane[s][l];
    end
  endtask

  // COMPARISON
  task automatic mismatch(string what, int expected, int seen);
    if (report(mismatches)) begin
      $display("[%0d] %s expected %0d seen %0d", cycle, what, expected, seen);
    end
  endtask

  task automatic compare(expect_t e);
    checks++;
    if (therm_if.emergency !== e.emergency) mismatch("emergency", e.emergency, therm_if.emergency);
    if (therm_if.emergency_rise !== e.emergency_rise) begin
      mismatch("emergency_rise", e.emergency_rise, therm_if.emergency_rise);
    end
    for (int d = 0; d < NUM_DIMMS; d++) begin
      if (int'(therm_if.step[d]) != e.step[d] || $isunknown(therm_if.step[d])) begin
        mismatch($sformatf("step[%0d]", d), e.step[d], int'(therm_if.step[d]));
      end
      if (therm_if.step_change[d] !== e.step_change[d]) begin
        mismatch($sformatf("step_change[%0d]", d), e.step_change[d], therm_if.step_change[d]);
      end
    end
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (therm_if.pd_req[s][r] !== e.pd_req[s][r]) begin
          mismatch($sformatf("pd_req[%0d][%0d]", s, r), e.pd_req[s][r], therm_if.pd_req[s][r]);
        end
      end
    end
    if (energy_if.est_valid !== e.est_valid) begin
      mismatch("est_valid", e.est_valid, energy_if.est_valid);
    end
    if (int'(energy_if.est_mw) != e.est_mw || $isunknown(energy_if.est_mw)) begin
      mismatch("est_mw", e.est_mw, int'(energy_if.est_mw));
    end
    if (int'(energy_if.est_cmd_mw) != e.est_cmd_mw || $isunknown(energy_if.est_cmd_mw)) begin
      mismatch("est_cmd_mw", e.est_cmd_mw, int'(energy_if.est_cmd_mw));
    end
  endtask

  // EVENT COUNTS
  expect_t last;

  task automatic count_events(expect_t e);
    for (int d = 0; d < NUM_DIMMS; d++) begin
      if (e.step[d] >= last.step[d] + 2) multi_rise++;
      if (e.step[d] + 2 <= last.step[d]) multi_fall++;
    end
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (e.pd_req[s][r] && !last.pd_req[s][r]) pd_rises++;
        if (!e.pd_req[s][r] && last.pd_req[s][r]) pd_drops++;
      end
    end
    if (e.est_valid) begin
      estimates++;
      if (e.est_mw == 16'hFFFF) saturated++;
    end
    if (e.est_cmd_mw != last.est_cmd_mw) cmd_changes++;
    last = e;
  endtask

  // CYCLE
  // Inputs are driven after the falling edge. The cycle's outputs are compared against the
  // model, the model takes the cycle's inputs, and the rising edge closes it.
  task automatic tick();
    expect_t e;
    bit in_reset;
    drive();
    #1;
    in_reset = !rst_n;
    e = model.outputs(in_reset);
    compare(e);
    count_events(e);
    if (in_reset) model.reset();
    else model.advance(now);
    if (mismatches > FAIL_LIMIT) finish_run();

    @(negedge clk);
    cycle++;
    clear_inputs();
  endtask

  // A value worked out by hand from the specification
  task automatic expect_value(string label, int expected, int seen);
    if (seen != expected) begin
      hand_errors++;
      $display("[%0d] %s: expected %0d seen %0d", cycle, label, expected, seen);
    end
  endtask

  task automatic reset_block(int cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  // EMERGENCY CASES
  // Cycle F + 3 after reset is the first with the level high when the pin is high through reset.
  task automatic case_pin_through_reset(int filter);
    int first_high;
    now.pin             = 1'b1;
    now.cfg.emer_filter = 2'(filter - 1);
    reset_block(3);
    first_high = 0;
    for (int n = 1; n <= 10; n++) begin
      if (therm_if.emergency && first_high == 0) first_high = n;
      tick();
    end
    expect_value($sformatf("pin high through reset, F %0d, first cycle", filter), filter + 3,
                 first_high);
    now.pin = 1'b0;
    repeat (8) tick();
  endtask

  // A pulse of length cycles on a quiet pin qualifies only when it is at least F long,
  // and then F + 2 cycles after the first high cycle.
  task automatic case_pulse(int filter, int length, bit high_pulse);
    int seen_at;
    bit changed;
    now.cfg.emer_filter = 2'(filter - 1);
    now.pin             = !high_pulse;
    repeat (10) tick();
    seen_at = -1;
    for (int n = 0; n < length + 12; n++) begin
      now.pin = (n < length) ? high_pulse : !high_pulse;
      #1;
      if (seen_at < 0 && therm_if.emergency == high_pulse) seen_at = n;
      tick();
    end
    changed = seen_at >= 0;
    expect_value($sformatf("F %0d pulse %0d level %0d qualified", filter, length, high_pulse),
                 length >= filter, changed);
    if (changed) begin
      expect_value($sformatf("F %0d pulse %0d latency", filter, length), filter + 2, seen_at);
    end
    if (high_pulse) begin
      if (changed) qualified[filter-1]++;
      else rejected[filter-1]++;
    end
    now.pin = 1'b0;
    repeat (10) tick();
  endtask

  // STEP CASES
  // With the reset thresholds (80, 85, 90, 95 C) and 2 C of hysteresis
  task automatic sample (int dimm, int temp);
    now.temp_valid[dimm] = 1'b1;
    now.temp[dimm]       = temp;
    tick();
    #1;
  endtask

  task automatic case_steps();
    default_cfg();
    now.temp_lost[0] = 1'b0;
    now.temp_lost[1] = 1'b0;
    repeat (2) tick();
    sample (0, 16 * 60);
    expect_value("60 C", 0, int'(therm_if.step[0]));
    sample (0, 16 * 91);
    expect_value("91 C jumps to step 3", 3, int'(therm_if.step[0]));
    expect_value("91 C step_change", 1, int'(therm_if.step_change[0]));
    sample (0, 16'h0588);
    expect_value("88.5 C holds step 3", 3, int'(therm_if.step[0]));
    expect_value("88.5 C no step_change", 0, int'(therm_if.step_change[0]));
    sample (0, 16'h057F);
    expect_value("87.94 C falls to step 2", 2, int'(therm_if.step[0]));
    sample (0, 16 * 70);
    expect_value("70 C falls to step 0", 0, int'(therm_if.step[0]));
    sample (1, 16 * 60);
    expect_value("60 C on DIMM 1", 0, int'(therm_if.step[1]));
    sample (1, 16 * 100);
    expect_value("100 C on DIMM 1 jumps to step 4", 4, int'(therm_if.step[1]));
    expect_value("DIMM 0 unchanged", 0, int'(therm_if.step[0]));

    now.temp_lost[0] = 1'b1;
    tick();
    #1;
    expect_value("lost gives SAFE_STEP", 4, int'(therm_if.step[0]));
    now.temp_lost[0] = 1'b0;
    tick();
    #1;
    expect_value("recovered, no sample yet", 4, int'(therm_if.step[0]));
    sample (0, 16 * 84);
    expect_value("84 C after recovery", 2, int'(therm_if.step[0]));
    repeat (4) tick();
  endtask

  // POWER-DOWN CASES
  task automatic case_power_down();
    int first_req;
    default_cfg();
    now.cfg.mode    = 4'b0100;
    now.cfg.pd_idle = 16'd5;
    put_lane(0, 0, CLS_RD, 2);
    tick();
    first_req = -1;
    for (int n = 1; n <= 8; n++) begin
      #1;
      if (first_req < 0 && therm_if.pd_req[0][2]) first_req = n;
      tick();
    end
    expect_value("pd_req after 5 idle cycles", 6, first_req);
    now.offered[0][2] = 1'b1;
    tick();
    #1;
    expect_value("pd_req drops after an offer", 0, int'(therm_if.pd_req[0][2]));
    repeat (6) tick();
    #1;
    expect_value("pd_req back", 1, int'(therm_if.pd_req[0][2]));
    put_lane(0, 1, CLS_PDE, 2);
    tick();
    repeat (10) tick();
    #1;
    expect_value("no pd_req in power-down", 0, int'(therm_if.pd_req[0][2]));
    put_lane(0, 0, CLS_EXIT, 2);
    tick();
    now.cfg.mode = 4'b1000;
    repeat (5) tick();
    #1;
    expect_value("pd_req under the thermal cap", 1, int'(therm_if.pd_req[0][2]));
    now.cfg.mode = 4'b0011;
    tick();
    #1;
    expect_value("pd_req drops without a cap", 0, int'(therm_if.pd_req[0][2]));
    repeat (4) tick();
  endtask

  // ENERGY CASES
  // 64 cycles of background only: 8 x 600 pJ per cycle is 1536 mW, with no command part.
  task automatic case_background();
    int seen_at;
    default_cfg();
    set_period(64);
    now.temp_lost[0] = 1'b1;
    now.temp_lost[1] = 1'b1;
    reset_block(2);
    for (int n = 1; n <= 63; n++) tick();
    now.period_end = 1'b1;
    tick();
    seen_at = -1;
    for (int n = 1; n <= 14; n++) begin
      #1;
      if (energy_if.est_valid) begin
        seen_at = n;
        expect_value("background estimate", 1536, int'(energy_if.est_mw));
      end
      tick();
    end
    expect_value("cycles from period_end to est_valid", 11, seen_at);
    expect_value("background command estimate", 0, int'(energy_if.est_cmd_mw));
    period_left = period_length - 14;
  endtask

  // 64 cycles with two reads of 1200 pJ every cycle: 2400 x 0.32 is 768 mW of commands, and
  // with the background 7200 pJ per cycle is 2304 mW. The command part follows est_valid by two
  // cycles.
  task automatic case_commands();
    int valid_at;
    int cmd_at;
    default_cfg();
    set_period(64);
    reset_block(2);
    for (int n = 1; n <= 64; n++) begin
      put_lane(0, 0, CLS_RD, 0);
      put_lane(0, 1, CLS_RD, 1);
      now.period_end = n == 64;
      tick();
    end
    valid_at = -1;
    cmd_at   = -1;
    for (int n = 1; n <= 16; n++) begin
      #1;
      if (energy_if.est_valid) begin
        valid_at = n;
        expect_value("estimate with reads", 2304, int'(energy_if.est_mw));
      end
      if (cmd_at < 0 && energy_if.est_cmd_mw != '0) begin
        cmd_at = n;
        expect_value("command estimate with reads", 768, int'(energy_if.est_cmd_mw));
      end
      tick();
    end
    expect_value("cycles from period_end to est_valid with reads", 11, valid_at);
    expect_value("cycles from period_end to the command estimate", 13, cmd_at);
    period_left = period_length - 16;
  endtask

  // RANDOM TRAFFIC
  int temp_target[NUM_DIMMS];

  task automatic random_thresholds();
    int base;
    int top;
    case (below(
        4
    ))
      0: base = -32768 + below(64);
      1: base = 32767 - 4 * 200;
      default: base = 16 * 60 + below(16 * 30);
    endcase
    top = base;
    for (int j = 0; j < THERM_STEPS; j++) begin
      now.cfg.therm_up[j] = TEMP_W'(top);
      top += 1 + below(160);
    end
    case (below(
        4
    ))
      0: now.cfg.therm_hyst = TEMP_W'($urandom);
      1: now.cfg.therm_hyst = '0;
      default: now.cfg.therm_hyst = TEMP_W'(below(96));
    endcase
    now.cfg.therm_safe_step = STEP_W'($urandom);
  endtask

  task automatic random_weights();
    bit full;
    full              = below(6) == 0;
    now.cfg.ew_act    = full ? '1 : WEIGHT_W'(below(4000));
    now.cfg.ew_rd     = full ? '1 : WEIGHT_W'(below(3000));
    now.cfg.ew_wr     = full ? '1 : WEIGHT_W'(below(3000));
    now.cfg.ew_ref_ab = full ? '1 : WEIGHT_W'($urandom);
    now.cfg.ew_ref_sb = full ? '1 : WEIGHT_W'(below(10000));
    now.cfg.bg_active = full ? '1 : WEIGHT_W'(below(1200));
    now.cfg.bg_pd     = full ? '1 : WEIGHT_W'(below(500));
    now.cfg.bg_sr     = full ? '1 : WEIGHT_W'(below(120));
  endtask

  task automatic random_period();
    int length;
    case (below(
        5
    ))
      0: length = 7 + below(6);
      1: length = 64;
      default: length = 16 + below(400);
    endcase
    if (length < 10) close_periods++;
    period_length = length;
    period_left   = length;
    case (below(
        4
    ))
      0: now.cfg.est_recip = RECIP_W'($urandom);
      1: now.cfg.est_recip = RECIP_W'(TWO_TO_32 / (16 + longint'(below(1000))));
      default: now.cfg.est_recip = RECIP_W'(TWO_TO_32 / longint'(length));
    endcase
  endtask

  // Run lengths of the pin spread around the filter length
  int pin_left;

  task automatic random_cycle(int idle_bias);
    // Configuration changes, as a commit would make them
    if (below(400) == 0) now.cfg.emer_filter = 2'($urandom);
    if (below(800) == 0) random_thresholds();
    if (below(600) == 0) random_weights();
    if (below(300) == 0) now.cfg.mode = 4'($urandom);
    if (below(500) == 0) now.cfg.pd_idle = (below(8) == 0) ? '0 : TIMEOUT_W'(1 + below(40));

    // Emergency pin
    if (pin_left == 0) begin
      now.pin  = !now.pin;
      pin_left = 1 + below(7);
    end
    pin_left--;

    // Temperatures
    for (int d = 0; d < NUM_DIMMS; d++) begin
      if (below(300) == 0) now.temp_lost[d] = !now.temp_lost[d] && below(3) == 0;
      if (below(50) == 0) begin
        temp_target[d] = signed16(now.cfg.therm_up[below(THERM_STEPS)]);
      end
      if (below(3) == 0) begin
        int spread;
        spread = int'(now.cfg.therm_hyst) + 4;
        if (spread > 400) spread = 400;
        now.temp_valid[d] = 1'b1;
        now.temp[d]       = temp_target[d] - spread - 8 + below(2 * spread + 16);
        if (below(20) == 0) now.temp[d] = int'(signed'(16'($urandom)));
        if (now.temp[d] > 32767) now.temp[d] = 32767;
        if (now.temp[d] < -32768) now.temp[d] = -32768;
      end
    end

    // Offers and lanes
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        now.offered[s][r] = below(idle_bias * (r + 1)) == 0;
      end
      for (int l = 0; l < NUM_PASS; l++) begin
        if (below(3) == 0) begin
          cmd_class_e cls;
          cls = cmd_class_e'(4'($urandom));
          if (below(4) == 0)
            cls = (below(2) == 0) ? CLS_EXIT : ((below(2) == 0) ? CLS_PDE : CLS_SRE);
          put_lane(s, l, cls, below(NUM_RANKS));
        end
      end
    end

    // Period ends
    period_left--;
    if (period_left <= 0) begin
      now.period_end = 1'b1;
      random_period();
    end
  endtask

  task automatic random_phase(int cycles);
    int idle_bias;
    pin_left = 1;
    for (int n = 0; n < cycles; n++) begin
      if (n % 5000 == 0) idle_bias = 1 + below(40);
      random_cycle(idle_bias);
      tick();
    end
  endtask

  // Both accumulators saturate at 2^40 - 1: with RECIP 1 the mean is 255 pJ, which is 81 mW.
  task automatic case_saturate();
    int seen;
    repeat (4) tick();
    random_weights();
    now.cfg.ew_act    = '1;
    now.cfg.ew_ref_ab = '1;
    now.cfg.bg_active = '1;
    now.cfg.bg_pd     = '1;
    now.cfg.bg_sr     = '1;
    now.cfg.est_recip = 32'd1;
    now.period_end    = 1'b1;
    tick();
    repeat (20) tick();
    for (int n = 0; n < SATURATE_CYCLES; n++) begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        put_lane(s, 0, CLS_ACT, 0);
        put_lane(s, 1, CLS_REF_AB, 1);
      end
      tick();
    end
    now.period_end = 1'b1;
    tick();
    seen = -1;
    repeat (14) begin
      #1;
      if (energy_if.est_valid) seen = int'(energy_if.est_mw);
      tick();
    end
    #1;
    expect_value("saturated accumulator", 81, seen);
    expect_value("saturated command accumulator", 81, int'(energy_if.est_cmd_mw));
  endtask

  // SUMMARY
  int unsigned chk_failures;

  task automatic finish_run();
    bit pass;
    string holes;
    chk_failures = u_thermal.u_thermal_chk.failures + u_energy.u_energy_est_chk.failures;
    holes = "";
    for (int f = 0; f < 4; f++) begin
      if (qualified[f] == 0) holes = {holes, $sformatf(" qualified_F%0d", f + 1)};
      if (rejected[f] == 0 && f > 0) holes = {holes, $sformatf(" rejected_F%0d", f + 1)};
    end
    if (multi_rise == 0) holes = {holes, " multi_rise"};
    if (multi_fall == 0) holes = {holes, " multi_fall"};
    if (pd_rises == 0 || pd_drops == 0) holes = {holes, " pd_req"};
    if (estimates < 100) holes = {holes, " estimates"};
    if (cmd_changes < 50) holes = {holes, " cmd_changes"};
    if (saturated == 0) holes = {holes, " saturated"};
    if (close_periods == 0) holes = {holes, " close_periods"};
    pass = mismatches == 0 && hand_errors == 0 && chk_failures == 0 && holes == "";
    $display("seed=%0d cycles=%0d checks=%0d mismatches=%0d hand_errors=%0d checker_failures=%0d",
             seed, cycle, checks, mismatches, hand_errors, chk_failures);
    $display("events: qualified=%0d/%0d/%0d/%0d rejected=%0d/%0d/%0d/%0d multi_rise=%0d",
             qualified[0], qualified[1], qualified[2], qualified[3], rejected[0], rejected[1],
             rejected[2], rejected[3], multi_rise);
    $display("events: multi_fall=%0d pd_rises=%0d pd_drops=%0d estimates=%0d cmd_changes=%0d",
             multi_fall, pd_rises, pd_drops, estimates, cmd_changes);
    $display("events: saturated=%0d close_periods=%0d", saturated, close_periods);
    if (pass) $display("PASS: tb_therm seed %0d", seed);
    else $display("FAIL: tb_therm seed %0d%s", seed, (holes == "") ? "" : {" holes:", holes});
    end_run(pass, "tb_therm");
  endtask

  initial begin
    seed = seed_from_args();
    model = new();
    cycle = 0;
    default_cfg();
    clear_inputs();
    now.pin          = 1'b0;
    now.temp_lost[0] = 1'b1;
    now.temp_lost[1] = 1'b1;
    now.temp[0]      = 0;
    now.temp[1]      = 0;
    period_left      = 1 << 30;
    rst_n            = 1'b0;
    drive();
    @(negedge clk);

    // Directed cases
    for (int f = 1; f <= 4; f++) case_pin_through_reset(f);
    for (int f = 1; f <= 4; f++) begin
      for (int length = 1; length <= f + 2; length++) begin
        case_pulse(f, length, 1'b1);
        case_pulse(f, length, 1'b0);
      end
    end
    case_steps();
    case_power_down();
    case_background();
    case_commands();

    // Random traffic, with a reset in the middle
    random_thresholds();
    random_phase(RANDOM_CYCLES / 2);
    reset_block(1 + below(4));
    random_period();
    random_phase(RANDOM_CYCLES / 2);
    if ($test$plusargs("saturate")) case_saturate();
    finish_run();
  end

endmodule
