// Unit testbench of tq_telem against telem_ref_pkg, compared every cycle.
`include "tq_tb_idle.svh"

module tb_telem;
  import tq_pkg::*;
  import telem_ref_pkg::*;
  import tq_tb_pkg::*;

  localparam int PHASES = 120;
  localparam int FAIL_LIMIT = 200;

  logic              clk;
  logic              rst_n;

  logic              pwr_valid;
  logic [  MW_W-1:0] pwr_sample;
  logic [      15:0] pwr_status;
  logic              temp_valid;
  logic              temp_dimm;
  logic [TEMP_W-1:0] temp_sample;
  logic [      15:0] temp_status;

  tq_cfg_if cfg_if ();
  tq_energy_if energy_if ();
  tq_telem_if telem_if ();

  tq_telem u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_if     (cfg_if.unit),
      .energy_if  (energy_if.unit),
      .pwr_valid  (pwr_valid),
      .pwr_sample (pwr_sample),
      .pwr_status (pwr_status),
      .temp_valid (temp_valid),
      .temp_dimm  (temp_dimm),
      .temp_sample(temp_sample),
      .temp_status(temp_status),
      .telem_if   (telem_if.telem)
  );

  tq_tb_clock u_clock (.clk(clk));

  // TESTBENCH STATE
  telem_ref    model;
  int unsigned seed;
  longint      cycle;
  bit          compare_on;
  int unsigned checks;
  int unsigned mismatches;

  // Stimulus of the current phase, in parts per thousand
  int          pwr_rate;
  int          temp_rate;
  int          bad_rate;
  int          range_rate;
  int          stuck_rate;
  int          step_rate;
  int          full_rate;
  int          est_rate;
  int          pwr_noise;
  int          temp_noise;

  int          pwr_level;
  int          pwr_last;
  int          pwr_repeat;  // copies of the last power sample still to send
  int          temp_level                                                   [          2];
  int          temp_last                                                    [          2];
  int          temp_repeat                                                  [          2];

  // Coverage, all of which must be reached
  int unsigned pt_seen                                                      [NUM_REASONS];
  int unsigned tt_seen                                                      [NUM_REASONS];
  int unsigned src_seen                                                     [          3];
  int unsigned fallbacks;
  int unsigned fallbacks_to_none;
  int unsigned lost_rise                                                    [          2];
  int unsigned lost_fall                                                    [          2];
  int unsigned pwr_outputs;
  int unsigned temp_outputs                                                 [          2];
  int unsigned pwr_back_to_back;
  int unsigned temp_back_to_back;
  int unsigned full_scale_used;
  int unsigned resets_in_stream;
  int unsigned filter_restarts;
  int unsigned est_pulses;
  bit          pwr_strobe_last;
  bit          temp_strobe_last;

  // FIELDS AS THE MODEL SEES THEM
  function automatic limits_t pt_limits();
    limits_t limits;
    limits.mask     = int'(cfg_if.cfg.pt_status_mask);
    limits.low      = int'(cfg_if.cfg.pt_min);
    limits.high     = int'(cfg_if.cfg.pt_max);
    limits.slew     = int'(cfg_if.cfg.pt_slew);
    limits.stale    = int'(cfg_if.cfg.pt_stale);
    limits.stuck    = int'(cfg_if.cfg.pt_stuck);
    limits.bad_run  = int'(cfg_if.cfg.pt_bad_run);
    limits.good_run = int'(cfg_if.cfg.pt_good_run);
    return limits;
  endfunction

  function automatic limits_t tt_limits();
    limits_t limits;
    limits.mask     = int'(cfg_if.cfg.tt_status_mask);
    limits.low      = int'($signed(cfg_if.cfg.tt_min));
    limits.high     = int'($signed(cfg_if.cfg.tt_max));
    limits.slew     = int'(cfg_if.cfg.tt_slew);
    limits.stale    = int'(cfg_if.cfg.tt_stale);
    limits.stuck    = int'(cfg_if.cfg.tt_stuck);
    limits.bad_run  = int'(cfg_if.cfg.tt_bad_run);
    limits.good_run = int'(cfg_if.cfg.tt_good_run);
    return limits;
  endfunction

  // CONFIGURATION
  // Values stay inside what the sanitizer lets through: MIN not above MAX, nothing zero.
  task automatic commit_random();
    int low;
    int high;
    cfg_if.cfg.pt_status_mask = chance(300) ? 16'hFFFF : 16'($urandom);
    if (chance(400)) begin
      low  = 0;
      high = 65535;
    end else begin
      low  = pick(0, 3000);
      high = pick(30000, 65535);
    end
    cfg_if.cfg.pt_min         = MW_W'(low);
    cfg_if.cfg.pt_max         = MW_W'(high);
    cfg_if.cfg.pt_slew        = MW_W'(chance(100) ? pick(1, 4) : pick(200, 9000));
    cfg_if.cfg.pt_stale       = TIMEOUT_W'(chance(100) ? pick(1, 3) : pick(15, 400));
    cfg_if.cfg.pt_stuck       = RUN_W'(chance(100) ? pick(1, 2) : chance(100) ? 255 : pick(3, 8));
    cfg_if.cfg.pt_bad_run     = RUN_W'(pick(1, 5));
    cfg_if.cfg.pt_good_run    = RUN_W'(pick(1, 8));

    cfg_if.cfg.tt_status_mask = chance(300) ? 16'hFFFF : 16'($urandom);
    if (chance(400)) begin
      low  = -32768;
      high = 32767;
    end else begin
      low  = pick(-1000, 0);
      high = pick(1200, 2400);
    end
    cfg_if.cfg.tt_min      = TEMP_W'(low);
    cfg_if.cfg.tt_max      = TEMP_W'(high);
    cfg_if.cfg.tt_slew     = TEMP_W'(chance(100) ? pick(1, 3) : pick(16, 300));
    cfg_if.cfg.tt_stale    = TIMEOUT_W'(chance(100) ? pick(1, 3) : pick(20, 600));
    cfg_if.cfg.tt_stuck    = RUN_W'(chance(100) ? 1 : chance(100) ? 255 : pick(3, 10));
    cfg_if.cfg.tt_bad_run  = RUN_W'(pick(1, 5));
    cfg_if.cfg.tt_good_run = RUN_W'(pick(1, 8));
  endtask

  task automatic phase_random();
    pwr_rate   = chance(150) ? 1000 : chance(200) ? 0 : pick(5, 400);
    temp_rate  = chance(150) ? 1000 : chance(200) ? 0 : pick(5, 400);
    bad_rate   = chance(300) ? 0 : pick(10, 400);
    range_rate = chance(300) ? 0 : pick(10, 300);
    stuck_rate = chance(300) ? 0 : pick(5, 100);
    step_rate  = pick(0, 100);
    full_rate  = chance(500) ? 0 : pick(5, 100);
    est_rate   = chance(300) ? 0 : pick(1, 20);
    pwr_noise  = pick(0, 3000);
    temp_noise = pick(0, 80);
  endtask

  // SAMPLES
  function automatic int next_power();
    int value;
    if (pwr_repeat > 0) begin
      pwr_repeat--;
      return pwr_last;
    end
    if (chance(stuck_rate)) begin
      pwr_repeat = pick(1, 2 * int'(cfg_if.cfg.pt_stuck) + 2);
      return pwr_last;
    end
    if (chance(step_rate)) pwr_level = pick(0, 65535);
    value = clip(pwr_level + pick(-pwr_noise, pwr_noise), 0, 65535);
    if (chance(full_rate)) value = chance(500) ? 0 : 65535;
    if (chance(range_rate)) begin
      if (cfg_if.cfg.pt_max != '1 && chance(500)) value = pick(int'(cfg_if.cfg.pt_max) + 1, 65535);
      else if (cfg_if.cfg.pt_min != '0) value = pick(0, int'(cfg_if.cfg.pt_min) - 1);
    end
    pwr_last = value;
    return value;
  endfunction

  function automatic int next_temp(int d);
    int value;
    int low;
    int high;
    low  = int'($signed(cfg_if.cfg.tt_min));
    high = int'($signed(cfg_if.cfg.tt_max));
    if (temp_repeat[d] > 0) begin
      temp_repeat[d]--;
      return temp_last[d];
    end
    if (chance(stuck_rate)) begin
      temp_repeat[d] = pick(1, 12);
      return temp_last[d];
    end
    if (chance(step_rate)) temp_level[d] = pick(-640, 2000);
    value = clip(temp_level[d] + pick(-temp_noise, temp_noise), -32768, 32767);
    if (chance(full_rate)) value = chance(500) ? -32768 : 32767;
    if (chance(range_rate)) begin
      if (high < 32767 && chance(500)) value = pick(high + 1, 32767);
      else if (low > -32768) value = pick(-32768, low - 1);
    end
    temp_last[d] = value;
    return value;
  endfunction

  function automatic int status_word(int mask);
    if (mask != 0 && chance(bad_rate)) begin
      int word;
      do word = int'($urandom_range(32'hFFFF)) & mask; while (word == 0);
      return word;
    end
    return int'($urandom_range(32'hFFFF)) & ~mask & 32'hFFFF;
  endfunction

  // COMPARE
  task automatic expect_value(string name, int expected, int seen);
    checks++;
    if (expected != seen) begin
      if (report(mismatches))
        $display("[%0d] %s expected %0d seen %0d", cycle, name, expected, seen);
    end
  endtask

  task automatic compare();
    outputs_t e;
    e = model.out;
    expect_value("pwr_valid", int'(e.pwr_valid), int'(telem_if.pwr_valid));
    expect_value("pwr_mw", e.pwr_mw, int'(telem_if.pwr_mw));
    expect_value("pwr_src", e.source, int'(telem_if.pwr_src));
    expect_value("src_switch", int'(e.src_switch), int'(telem_if.src_switch));
    expect_value("fallback", int'(e.fallback), int'(telem_if.fallback));
    expect_value("pt_reject", int'(e.pt_reject), int'(telem_if.pt_reject));
    expect_value("tt_reject", int'(e.tt_reject), int'(telem_if.tt_reject));
    for (int d = 0; d < 2; d++) begin
      expect_value($sformatf("temp_valid[%0d]", d), int'(e.temp_valid[d]),
                   int'(telem_if.temp_valid[d]));
      expect_value($sformatf("temp[%0d]", d), e.temp[d], int'($signed(telem_if.temp[d])));
      expect_value($sformatf("temp_raw[%0d]", d), e.temp_raw[d], int'($signed(telem_if.temp_raw[d]
                   )));
      expect_value($sformatf("temp_lost[%0d]", d), int'(e.temp_lost[d]),
                   int'(telem_if.temp_lost[d]));
    end
  endtask

  task automatic collect();
    outputs_t e;
    e = model.out;
    for (int r = 0; r < NUM_REASONS; r++) begin
      pt_seen[r] += int'(e.pt_reject[r]);
      tt_seen[r] += int'(e.tt_reject[r]);
    end
    src_seen[e.source]++;
    fallbacks += int'(e.fallback);
    fallbacks_to_none += int'(e.fallback && e.source == SOURCE_NONE);
    pwr_outputs += int'(e.pwr_valid);
    for (int d = 0; d < 2; d++) temp_outputs[d] += int'(e.temp_valid[d]);
  endtask

  // CYCLE
  // Inputs are driven after the falling edge, and the model takes the same inputs for the coming
  // rising edge. Outputs of the last edge are compared first.
  task automatic tick(bit drive_pwr, int pwr_value, int pwr_word, bit drive_temp, int dimm,
                      int temp_value, int temp_word, bit est);
    inputs_t  sample_in;
    outputs_t earlier;
    if (compare_on && rst_n) compare();
    if (mismatches > FAIL_LIMIT) finish_run();

    pwr_valid = drive_pwr;
    pwr_sample = MW_W'(pwr_value);
    pwr_status = 16'(pwr_word);
    temp_valid = drive_temp;
    temp_dimm = 1'(dimm);
    temp_sample = TEMP_W'(temp_value);
    temp_status = 16'(temp_word);
    energy_if.est_valid = est;
    energy_if.est_mw = MW_W'($urandom);

    sample_in.pwr_valid = drive_pwr;
    sample_in.pwr_sample = pwr_value;
    sample_in.pwr_status = pwr_word;
    sample_in.temp_valid = drive_temp;
    sample_in.temp_dimm = dimm;
    sample_in.temp_sample = temp_value;
    sample_in.temp_status = temp_word;
    sample_in.est_valid = est;

    pwr_back_to_back += int'(rst_n && drive_pwr && pwr_strobe_last);
    temp_back_to_back += int'(rst_n && drive_temp && temp_strobe_last);
    pwr_strobe_last  = drive_pwr;
    temp_strobe_last = drive_temp;
    est_pulses += int'(rst_n && est);

    earlier = model.out;
    model.step(rst_n, sample_in, pt_limits(), tt_limits());
    if (rst_n) begin
      collect();
      for (int d = 0; d < 2; d++) begin
        if (earlier.temp_lost[d] && !model.out.temp_lost[d]) lost_fall[d]++;
        if (!earlier.temp_lost[d] && model.out.temp_lost[d]) lost_rise[d]++;
      end
      if (model.out.pwr_valid && (model.out.pwr_mw == 0 || model.out.pwr_mw == 65535))
        full_scale_used++;
      filter_restarts += int'(model.power.restart) + int'(model.dimm[0].restart) +
          int'(model.dimm[1].restart);
    end

    @(negedge clk);
    cycle++;
    compare_on = 1'b1;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick(0, 0, 0, 0, 0, 0, 0, 0);
  endtask

  // One cycle of random traffic under the current phase
  task automatic random_cycle();
    bit drive_pwr;
    bit drive_temp;
    int dimm;
    int pwr_value;
    int temp_value;
    drive_pwr = chance(pwr_rate);
    drive_temp = chance(temp_rate);
    dimm = int'($urandom_range(1));
    pwr_value = drive_pwr ? next_power() : int'($urandom_range(32'hFFFF));
    temp_value = drive_temp ? next_temp(dimm) : int'($urandom_range(32'hFFFF));
    tick(drive_pwr, pwr_value, status_word(int'(cfg_if.cfg.pt_status_mask)), drive_temp, dimm,
         temp_value, status_word(int'(cfg_if.cfg.tt_status_mask)), chance(est_rate));
  endtask

  task automatic reset_block(int cycles);
    rst_n = 1'b0;
    repeat (cycles) random_cycle();
    rst_n = 1'b1;
  endtask

  // DIRECTED CASES
  // Both DIMMs go quiet at different times, then a lower STALE expires them in the same cycle.
  task automatic case_double_stale();
    cfg_if.cfg.tt_status_mask = 16'h0001;
    cfg_if.cfg.tt_min = TEMP_W'(-640);
    cfg_if.cfg.tt_max = TEMP_W'(2000);
    cfg_if.cfg.tt_stale = TIMEOUT_W'(1000);
    cfg_if.cfg.tt_stuck = RUN_W'(100);
    for (int k = 0; k < 10; k++) begin
      tick(0, 0, 0, 1, k % 2, 600 + k, 0, 0);
    end
    idle(200);
    cfg_if.cfg.tt_stale = TIMEOUT_W'(50);
    idle(20);
  endtask

  // Telemetry comes up earlier any estimate, then goes silent, so the source falls back to none
  task automatic case_fallback_to_none();
    cfg_if.cfg.pt_status_mask = 16'h0001;
    cfg_if.cfg.pt_min = '0;
    cfg_if.cfg.pt_max = '1;
    cfg_if.cfg.pt_slew = MW_W'(4000);
    cfg_if.cfg.pt_stale = TIMEOUT_W'(40);
    cfg_if.cfg.pt_stuck = RUN_W'(16);
    cfg_if.cfg.pt_bad_run = RUN_W'(4);
    cfg_if.cfg.pt_good_run = RUN_W'(3);
    reset_block(2);
    for (int k = 0; k < 8; k++) tick(1, 20000 + 7 * k, 0, 0, 0, 0, 0, 0);
    idle(60);
    tick(0, 0, 0, 0, 0, 0, 0, 1);
    idle(10);
  endtask

  task automatic finish_run();
    string missing;
    int unsigned failures;
    bit pass;
    failures = u_dut.u_telem_chk.failures;
    missing  = "";
    for (int r = 0; r < NUM_REASONS; r++) begin
      if (pt_seen[r] == 0) missing = {missing, $sformatf(" pt_reject[%0d]", r)};
      if (tt_seen[r] == 0) missing = {missing, $sformatf(" tt_reject[%0d]", r)};
    end
    for (int s = 0; s < 3; s++)
      if (src_seen[s] == 0) missing = {missing, $sformatf(" source%0d", s)};
    for (int d = 0; d < 2; d++) begin
      if (lost_rise[d] == 0) missing = {missing, $sformatf(" lost_rise%0d", d)};
      if (lost_fall[d] == 0) missing = {missing, $sformatf(" lost_fall%0d", d)};
      if (temp_outputs[d] == 0) missing = {missing, $sformatf(" temp_valid%0d", d)};
    end
    if (fallbacks == 0) missing = {missing, " fallback"};
    if (fallbacks_to_none == 0) missing = {missing, " fallback_to_none"};
    if (pwr_outputs == 0) missing = {missing, " pwr_valid"};
    if (pwr_back_to_back == 0) missing = {missing, " pwr_back_to_back"};
    if (temp_back_to_back == 0) missing = {missing, " temp_back_to_back"};
    if (full_scale_used == 0) missing = {missing, " full_scale"};
    if (model.double_stale == 0) missing = {missing, " double_stale"};
    if (resets_in_stream == 0) missing = {missing, " reset_in_stream"};
    if (filter_restarts == 0) missing = {missing, " filter_restart"};
    if (est_pulses == 0) missing = {missing, " est_valid"};

    $display("tb_telem seed=%0d cycles=%0d checks=%0d pt_reject=%0d/%0d/%0d/%0d/%0d", seed, cycle,
             checks, pt_seen[0], pt_seen[1], pt_seen[2], pt_seen[3], pt_seen[4]);
    $display("  tt_reject=%0d/%0d/%0d/%0d/%0d fallbacks=%0d (to none %0d) lost=%0d/%0d",
             tt_seen[0], tt_seen[1], tt_seen[2], tt_seen[3], tt_seen[4], fallbacks,
             fallbacks_to_none, lost_rise[0] + lost_rise[1], lost_fall[0] + lost_fall[1]);
    $display("  outputs pwr=%0d temp=%0d/%0d double_stale=%0d resets=%0d filter_restarts=%0d",
             pwr_outputs, temp_outputs[0], temp_outputs[1], model.double_stale, resets_in_stream,
             filter_restarts);

    pass = mismatches == 0 && failures == 0 && missing == "" && checks > 0;
    if (pass) $display("tb_telem mismatches=0 checker=0 PASS");
    else
      $display("tb_telem mismatches=%0d checker=%0d not reached:%s FAIL", mismatches, failures,
               missing);
    end_run(pass, "tb_telem");
  endtask

  // MAIN
  initial begin
    seed = seed_from_args();
    model = new();
    cycle = 0;
    compare_on = 1'b0;
    checks = 0;
    mismatches = 0;
    fallbacks = 0;
    fallbacks_to_none = 0;
    pwr_outputs = 0;
    pwr_back_to_back = 0;
    temp_back_to_back = 0;
    full_scale_used = 0;
    resets_in_stream = 0;
    filter_restarts = 0;
    est_pulses = 0;
    pwr_strobe_last = 0;
    temp_strobe_last = 0;
    foreach (pt_seen[r]) begin
      pt_seen[r] = 0;
      tt_seen[r] = 0;
    end
    foreach (src_seen[s]) src_seen[s] = 0;
    for (int d = 0; d < 2; d++) begin
      lost_rise[d] = 0;
      lost_fall[d] = 0;
      temp_outputs[d] = 0;
      temp_level[d] = 600;
      temp_last[d] = 600;
      temp_repeat[d] = 0;
    end
    pwr_level = 15000;
    pwr_last = 15000;
    pwr_repeat = 0;

    `TQ_TB_IDLE_CFG(cfg_if)
    commit_random();
    phase_random();
    rst_n = 1'b0;
    @(negedge clk);
    reset_block(3);

    case_double_stale();
    case_fallback_to_none();

    for (int p = 0; p < PHASES; p++) begin
      int length;
      phase_random();
      if (chance(500)) commit_random();
      length = pick(300, 3000);
      for (int c = 0; c < length; c++) begin
        if (chance(1)) begin
          resets_in_stream++;
          reset_block(pick(1, 3));
        end
        random_cycle();
      end
    end
    idle(10);
    finish_run();
  end

endmodule
