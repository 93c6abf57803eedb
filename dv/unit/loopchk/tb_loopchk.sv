module tb_loopchk;
  import tq_pkg::*;

  // CLOCK, RESET AND SEED
  logic clk;
  logic rst_n = 1'b0;

  tq_tb_clock u_clock (.clk(clk));

  int unsigned seed = 1;
  string log_path = "loopchk.csv";
  longint cycle;  // 1 is the first cycle with rst_n high
  int unsigned errors;

  // UNIT UNDER TEST
  tq_cfg_if cfg_if ();
  tq_telem_if telem_if ();
  tq_energy_if energy_if ();
  tq_therm_if therm_if ();
  tq_limit_if limit_if ();
  tq_loop_if loop_if ();
  tq_ecredit_if ecredit_if ();
  tq_pool_if pool_if ();

  tq_cap_loop dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_if    (cfg_if),
      .telem_if  (telem_if),
      .energy_if (energy_if),
      .therm_if  (therm_if),
      .limit_if  (limit_if),
      .loop_if   (loop_if),
      .ecredit_if(ecredit_if),
      .pool_if   (pool_if)
  );

  // The pool's limit is PWR_LIMIT and pooling is not in use, except in a few rejoins: the limit is
  // then min(POOL_FLOOR, PWR_LIMIT) in the rejoin and up to two cycles after it
  logic pool_rejoin = 1'b0;
  logic pool_hold = 1'b0;
  logic [MW_W-1:0] pool_floor = '0;
  assign pool_if.limit  = (pool_hold && pool_floor < cfg_if.cfg.pwr_limit) ? pool_floor :
      cfg_if.cfg.pwr_limit;
  assign pool_if.in_use = pool_rejoin;
  assign pool_if.rejoin = pool_rejoin;

  `include "tb_loop_inputs.svh"

  // ACTIVE REGISTERS AT THEIR RESET VALUES
  function automatic cfg_t reset_cfg();
    cfg_t c = '0;
    c.mode = 4'h0;
    c.bucket_len = 9'd64;
    c.est_period = 20'd16384;
    c.est_recip = 32'd262144;
    c.tfaw = 8'd32;
    c.trrd_s = 8'd8;
    c.trrd_l = 8'd13;
    foreach (c.rank_act_limit[s, r]) c.rank_act_limit[s][r] = 16'd1024;
    foreach (c.subch_act_limit[s]) c.subch_act_limit[s] = 16'd2048;
    c.chan_act_limit = 16'd4096;
    c.min_share = 16'd8;
    foreach (c.rd_rate[s]) begin
      c.rd_rate[s]  = 10'd512;
      c.wr_rate[s]  = 10'd512;
      c.rd_depth[s] = 10'd64;
      c.wr_depth[s] = 10'd64;
    end
    c.ramp_act = 16'd64;
    c.ramp_rate = 10'd32;
    c.emer_filter = 2'd0;
    c.emer_act_limit = 16'd16;
    c.emer_rd_rate = 10'd64;
    c.emer_wr_rate = 10'd64;
    c.starve_bound = 16'd1024;
    c.trefi = 16'd1248;
    c.postpone_limit = 4'd4;
    c.pullin_limit = 4'd4;
    c.pullin_timeout = 16'd256;
    c.raaimt = 9'd32;
    c.raammt = 9'd96;
    c.raa_ref_dec = 9'd32;
    c.temp_high = 16'h0550;
    c.therm_up[0] = 16'h0500;
    c.therm_up[1] = 16'h0550;
    c.therm_up[2] = 16'h05A0;
    c.therm_up[3] = 16'h05F0;
    c.therm_hyst = 16'h0020;
    c.therm_safe_step = 3'd4;
    c.therm_act_limit[0] = 16'd512;
    c.therm_act_limit[1] = 16'd256;
    c.therm_act_limit[2] = 16'd128;
    c.therm_act_limit[3] = 16'd64;
    c.therm_rd_rate[0] = 10'd384;
    c.therm_rd_rate[1] = 10'd256;
    c.therm_rd_rate[2] = 10'd128;
    c.therm_rd_rate[3] = 10'd64;
    c.therm_wr_rate = c.therm_rd_rate;
    c.pwr_limit = 16'd20000;
    c.kp = 16'h0100;
    c.ki = 16'h0800;
    c.setpoint_step = 16'd500;
    c.safe_budget = 16'd4096;
    c.budget_min = 16'd256;
    c.budget_max = 16'hFFFF;
    c.credit_depth = 20'd16384;
    c.budget_step = 12'd16;
    c.pt_status_mask = 16'hFFFF;
    c.pt_max = 16'd60000;
    c.pt_slew = 16'd4000;
    c.pt_stale = 16'd2048;
    c.pt_stuck = 8'd16;
    c.pt_bad_run = 8'd4;
    c.pt_good_run = 8'd8;
    c.tt_status_mask = 16'hFFFF;
    c.tt_min = 16'hFD80;
    c.tt_max = 16'h07D0;
    c.tt_slew = 16'h0050;
    c.tt_stale = 16'd32768;
    c.tt_stuck = 8'd255;
    c.tt_bad_run = 8'd4;
    c.tt_good_run = 8'd8;
    c.ew_act = 16'd2000;
    c.ew_rd = 16'd1200;
    c.ew_wr = 16'd1400;
    c.ew_ref_ab = 16'd40000;
    c.ew_ref_sb = 16'd6000;
    c.bg_active = 16'd600;
    c.bg_pd = 16'd250;
    c.bg_sr = 16'd60;
    c.pd_idle = 16'd512;
    return c;
  endfunction

  // PLANT: COMMAND POWER FOLLOWS THE SMALLER OF THE DEMAND AND THE APPLIED BUDGET
  real plant_bg, plant_tau, noise_mw, demand_mw;
  real cmd_mw, board_mw, smooth_mw;
  real period_board, period_cmd;
  logic [MW_W-1:0] budget_seen = '1;
  int period_cycles;
  int interval_min, interval_max;
  longint next_sample;

  // WITHHOLD COUNTS, A PATTERN PER PERIOD
  typedef enum int {
    HELD_BIND,  // the credit alone withholds in many cycles
    HELD_NONE,  // no leave-out of the credit alone in the period
    HELD_SPARSE,  // a few single leave-outs, so some periods count none and some one or two
    HELD_SINGLE,  // exactly one leave-out in the middle of the period
    HELD_FULL,  // eight in every cycle
    NUM_HELD
  } held_e;
  held_e held_kind;
  int held_rate;  // chance in 256 of a cycle with leave-outs
  bit held_extra;
  int held_kinds[held_e];

  // SCHEDULE
  longint period;
  int est_delay = -1;  // cycles from a period end to est_valid, drawn per period when negative
  longint next_est = -1;
  longint next_cmd = -1;
  real cmd_report;
  int delays[int];
  longint run_cycles = 90000;
  cfg_t next_cfg;
  bit cfg_pending;
  longint cfg_when = -1;  // cycle of the pending commit, or -1 for any cycle clear of the ends
  bit exit_after_switch;  // clear MODE bit 2 three cycles after the next switch
  pwr_src_e src_next;
  bit src_pending;
  longint src_phase;  // cycle of the period for the switch, or -1 for any cycle clear of the ends
  longint next_limit_step, next_demand, next_therm, next_emer;
  bit entry_at_est;  // the pending commit waits for the next est_valid and falls in its cycle
  bit rejoin_wanted;  // a rejoin starts with the next period
  bit rejoin_on;  // a rejoin is driven
  longint rejoin_end = -1, floor_end = -1;  // its last cycle, and the last one of the floor
  int switch_after_est;  // the pending switch falls this many cycles after the next est_valid

  function automatic real gauss();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Changes that land away from the period pulses, whose coincidence the specification leaves open
  function automatic bit clear_of_period(longint c);
    longint phase = c % period;
    return phase > 24 && phase < period - 24;
  endfunction

  // STIMULUS
  int fd;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("log=%s", log_path));
    process::self().srandom(seed);

    period = 256 * (4 + (seed - 1) % 3);
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("est_delay=%d", est_delay));
    void'($value$plusargs("cycles=%d", run_cycles));

    plant_bg = 1200.0 + real'($urandom_range(800));
    plant_tau = 100.0 + real'($urandom_range(400));
    noise_mw = real'($urandom_range(20));
    demand_mw = 6000.0 + real'($urandom_range(8000));
    interval_min = $urandom_range(96, 16);
    interval_max = interval_min + $urandom_range(96, 0);
    cmd_mw = demand_mw;
    board_mw = plant_bg + cmd_mw;
    smooth_mw = board_mw;
    next_limit_step = 8000 + $urandom_range(4000);
    next_demand = 5000 + $urandom_range(5000);
    next_therm = 2000 + $urandom_range(3000);
    next_emer = 4000 + $urandom_range(8000);
    new_held_pattern();

    cfg_if.cfg = reset_cfg();
    if (seed % 6 == 0) cfg_if.cfg.mode[MODE_PWRCAP] = 1'b1;
    idle_inputs(1'b0);

    fd = $fopen(log_path, "w");
    if (fd == 0) $fatal(1, "FAIL loopchk: cannot write %s", log_path);
    write_header();

    // inputs change just after a rising edge and hold for the cycle
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      cycle++;
      drive(cycle);
      @(posedge clk);
    end
  end

  function automatic void new_held_pattern();
    held_kind  = held_e'($urandom_range(NUM_HELD - 1));
    held_rate  = $urandom_range(255, 4);
    held_extra = 1'b1;
    if (held_kinds.exists(held_kind)) held_kinds[held_kind]++;
    else held_kinds[held_kind] = 1;
  endfunction

  // One cycle of leave-out counts, 0 to 8 each
  task automatic drive_held(longint c);
    logic [EHELD_W-1:0] credit_count = '0;
    bit busy = $urandom_range(255) < held_rate;
    case (held_kind)
      HELD_BIND:   if (busy) credit_count = EHELD_W'($urandom_range(8, 1));
      HELD_SPARSE: if (busy && $urandom_range(63) == 0) credit_count = 4'd1;
      HELD_SINGLE: begin
        // the one leave-out goes in the middle of the period
        if (held_extra && c % period == period / 2) begin
          credit_count = 4'd1;
          held_extra   = 1'b0;
        end
      end
      HELD_FULL:   credit_count = 4'd8;
      default:     ;
    endcase
    ecredit_if.credit_held <= credit_count;
  endtask

  task automatic drive(longint c);
    cfg_t k = cfg_if.cfg;
    int   bucket_len = int'(k.bucket_len);

    // timebase
    cfg_if.bucket_end <= (c % bucket_len) == 0;
    cfg_if.period_end <= (c % period) == 0;
    cfg_if.window_end <= (c % (16 * bucket_len)) == 0;
    cfg_if.bucket <= 4'((c - 1) / bucket_len);

    // plant, first order toward the background plus the command power the budget lets through
    if (k.mode[MODE_PWRCAP] || ecredit_if.in_force)
      cmd_mw += (((demand_mw < real'(budget_seen)) ? demand_mw : real'(budget_seen)) - cmd_mw) / plant_tau;
    else cmd_mw += (demand_mw - cmd_mw) / plant_tau;
    board_mw = plant_bg + cmd_mw;
    period_board += board_mw;
    period_cmd += cmd_mw;
    period_cycles++;

    // telemetry power, raw and held at once, smoothed late
    telem_if.pwr_valid <= 1'b0;
    if (c >= next_sample) begin
      real v = board_mw + noise_mw * gauss();
      if (v < 0.0) v = 0.0;
      next_sample = c + $urandom_range(interval_max, interval_min);
      telem_if.pwr_raw <= MW_W'(longint'(v));
      smooth_mw += (v - smooth_mw) / 8.0;
      telem_if.pwr_valid <= 1'b1;
      telem_if.pwr_mw <= MW_W'(longint'(smooth_mw));
    end

    // The mean is ready from the sixth cycle after the period end, so 5 and 6 are drawn often to
    // pin that edge down. The command part follows two cycles after the estimate.
    if (c % period == 0) begin
      int d = est_delay;
      if (d < 0) begin
        int pick = $urandom_range(99);
        d = pick < 20 ? 5 : pick < 45 ? 6 : $urandom_range(11, 7);
      end
      next_est = c + d;
      if (delays.exists(d)) delays[d]++;
      else delays[d] = 1;
      // an entry in the cycle of the estimate pulse, so a step starts in the entry cycle
      if (entry_at_est && cfg_pending) begin
        cfg_when = next_est;
        entry_at_est = 1'b0;
      end
      // a rejoin that ends from one cycle before to three after the pulse, so the step of the
      // pulse starts while the setpoint tracks the rejoin and ends after it. The floor lasts to the
      // pulse at least, and ends before the step does.
      if (rejoin_on && rejoin_end < 0) begin
        rejoin_end = next_est + longint'($urandom_range(4)) - 1;
        floor_end  = (rejoin_end < next_est ? next_est : rejoin_end) + longint'($urandom_range(2));
      end
      // a switch that drops the step of the pulse
      if (switch_after_est > 0 && src_pending) begin
        src_phase = (next_est + longint'(switch_after_est)) % period;
        switch_after_est = 0;
      end
    end
    energy_if.est_valid <= 1'b0;
    if (c == next_est) begin
      energy_if.est_valid <= 1'b1;
      energy_if.est_mw <= MW_W'(longint'(period_board / real'(period_cycles) * 1.03));
      cmd_report = period_cmd / real'(period_cycles) * (0.8 + 0.5 * real'($urandom_range(100)) / 100.0);
      next_cmd = c + 2;
      period_board = 0.0;
      period_cmd = 0.0;
      period_cycles = 0;
    end
    if (c == next_cmd) energy_if.est_cmd_mw <= MW_W'(longint'(cmd_report));

    // withhold counts. A rejoin runs over one whole period, which has no leave-out of the credit
    // alone, and its floor lies below the power and the limit, so the step at its end is frozen
    // with a falling integral term and ends on a limit more than SETPOINT_STEP higher.
    if (c % period == 1) begin
      new_held_pattern();
      if (rejoin_wanted) begin
        rejoin_wanted = 1'b0;
        rejoin_on = 1'b1;
        rejoin_end = -1;
        floor_end = -1;
        held_kinds[held_kind]--;
        held_kind = HELD_NONE;
        if (held_kinds.exists(held_kind)) held_kinds[held_kind]++;
        else held_kinds[held_kind] = 1;
        pool_floor = floor_below((board_mw < real'(k.pwr_limit)) ? board_mw : real'(k.pwr_limit),
                                 k.setpoint_step);
      end
    end
    drive_held(c);

    // pool rejoin and its limit
    pool_rejoin <= rejoin_on && (rejoin_end < 0 || c <= rejoin_end);
    pool_hold <= rejoin_on && (floor_end < 0 || c <= floor_end);
    if (rejoin_on && floor_end >= 0 && c >= floor_end) rejoin_on = 1'b0;

    // thermal steps and emergency level
    therm_if.step_change <= '0;
    therm_if.emergency_rise <= 1'b0;
    if (c >= next_therm) begin
      int d = $urandom_range(NUM_DIMMS - 1);
      logic [STEP_W-1:0] s = STEP_W'($urandom_range(6));
      if ($urandom_range(2) != 0) s = '0;
      therm_if.step[d] <= s;
      therm_if.step_change[d] <= s != therm_if.step[d];
      next_therm = c + $urandom_range(9000, 1500);
    end
    if (c >= next_emer) begin
      therm_if.emergency <= ~therm_if.emergency;
      therm_if.emergency_rise <= ~therm_if.emergency;
      next_emer = c + (therm_if.emergency ? $urandom_range(20000, 6000) : $urandom_range(1500, 200));
    end

    // demand, sometimes below the budget so that the credit withholds nothing
    if (c >= next_demand) begin
      demand_mw   = 1000.0 + real'($urandom_range(14000));
      next_demand = c + $urandom_range(12000, 4000);
    end

    // configuration and source schedule
    cfg_if.commit <= 1'b0;
    telem_if.src_switch <= 1'b0;
    schedule(c);
    if (cfg_pending && !entry_at_est && (cfg_when < 0 ? clear_of_period(c) : c == cfg_when)) begin
      cfg_if.cfg <= next_cfg;
      cfg_if.commit <= 1'b1;
      cfg_pending = 1'b0;
      cfg_when = -1;
    end
    if (src_pending && switch_after_est == 0 &&
        (src_phase < 0 ? clear_of_period(c) : c % period == src_phase)) begin
      // a step starts on the switch, and the exit drops it in its fourth cycle
      if (exit_after_switch) begin
        cfg_t k = cfg_pending ? next_cfg : cfg_if.cfg;
        k.mode[MODE_PWRCAP] = 1'b0;
        change(k);
        cfg_when = c + 3;
        exit_after_switch = 1'b0;
      end
      telem_if.pwr_src <= src_next;
      telem_if.src_switch <= src_next != telem_if.pwr_src;
      telem_if.fallback <= telem_if.pwr_src == SRC_TELEM && src_next != SRC_TELEM;
      src_pending = 1'b0;
    end else begin
      telem_if.fallback <= 1'b0;
    end
  endtask

  function automatic void set_src(pwr_src_e s, longint phase = -1);
    src_next = s;
    src_phase = phase;
    src_pending = 1'b1;
  endfunction

  function automatic void change(cfg_t c);
    next_cfg = c;
    cfg_pending = 1'b1;
  endfunction

  function automatic logic [MW_W-1:0] limit_near(real share);
    return MW_W'(int'(plant_bg + share * demand_mw));
  endfunction

  // A limit 2000 to 5000 mW from the given one, more than any SETPOINT_STEP of the run, so a
  // setpoint that started from the old limit would ramp and differ at the next step
  function automatic logic [MW_W-1:0] limit_away(logic [MW_W-1:0] from);
    int room = int'(from) - int'(plant_bg) - 500;
    if (room >= 2000 && $urandom_range(1) == 0)
      return MW_W'(int'(from) - int'($urandom_range(room < 5000 ? room : 5000, 2000)));
    return MW_W'(int'(from) + int'($urandom_range(5000, 2000)));
  endfunction

  // POOL_FLOOR 300 to 1500 mW more than SETPOINT_STEP below the given power, or 0, so a setpoint
  // left at the floor would need a ramp step to reach the limit
  function automatic logic [MW_W-1:0] floor_below(real mw, logic [MW_W-1:0] sp_step);
    longint v = longint'(mw) - longint'(sp_step) - longint'($urandom_range(1500, 300));
    return MW_W'(v < 0 ? 0 : v);
  endfunction

  // A rejoin from the start of the next period to the cycles around its estimate pulse
  function automatic void start_rejoin();
    rejoin_wanted = 1'b1;
  endfunction

  // Other sources of the combiner, drawn anew at every commit that touches them
  function automatic void draw_sources(ref cfg_t k);
    foreach (k.rank_act_limit[s, r]) k.rank_act_limit[s][r] = ACT_LIMIT_W'($urandom_range(1100, 1));
    foreach (k.subch_act_limit[s]) k.subch_act_limit[s] = ACT_LIMIT_W'($urandom_range(2200, 1));
    k.chan_act_limit = ACT_LIMIT_W'($urandom_range(4400, 1));
    foreach (k.rd_rate[s]) begin
      k.rd_rate[s] = RATE_W'($urandom_range(600, 1));
      k.wr_rate[s] = RATE_W'($urandom_range(600, 1));
    end
    k.ramp_act = ACT_LIMIT_W'($urandom_range(200, 1));
    k.ramp_rate = RATE_W'($urandom_range(64, 1));
    k.emer_act_limit = ACT_LIMIT_W'($urandom_range(300, 1));
    k.emer_rd_rate = RATE_W'($urandom_range(200, 1));
    k.emer_wr_rate = RATE_W'($urandom_range(200, 1));
    foreach (k.therm_act_limit[i]) begin
      k.therm_act_limit[i] = ACT_LIMIT_W'($urandom_range(1100, 1));
      k.therm_rd_rate[i]   = RATE_W'($urandom_range(600, 1));
      k.therm_wr_rate[i]   = RATE_W'($urandom_range(600, 1));
    end
  endfunction

  // Command weights, with a peak sometimes above the budget so that the credit stays in force for
  // a while after an exit
  function automatic void draw_weights(ref cfg_t k);
    k.ew_act = WEIGHT_W'($urandom_range(60000, 500));
    k.ew_rd  = WEIGHT_W'($urandom_range(30000, 500));
    k.ew_wr  = WEIGHT_W'($urandom_range(30000, 500));
  endfunction

  // Segments: entry, limit steps, fallback and return, switches next to a period end, safe level,
  // gain changes, a clipping BUDGET_MIN and BUDGET_MAX, exits with quick and late re-entries
  task automatic schedule(longint c);
    cfg_t k = cfg_pending ? next_cfg : cfg_if.cfg;
    case (c)
      // the setpoint takes PWR_LIMIT while MODE bit 2 is clear and in the entry cycle, so a limit
      // set before the entry and one set with it both start the setpoint
      600: begin
        k.pwr_limit = limit_near(0.8);
        change(k);
      end
      1000: begin
        k.mode = {1'($urandom_range(1)), 1'b1, 2'($urandom_range(3))};
        k.pwr_limit = limit_away(k.pwr_limit);
        k.bucket_len = 9'd16;
        k.est_period = 20'(period);
        k.est_recip = 32'((64'd1 << 32) / 64'(period));
        k.setpoint_step = MW_W'($urandom_range(1500, 100));
        if (seed % 2 == 0) begin
          k.ki = GAIN_W'($urandom_range(16'h1800, 16'h0200));
          k.kp = GAIN_W'($urandom_range(16'h0800, 16'h0000));
        end
        k.budget_step = BSTEP_W'($urandom_range(200, 1));
        k.safe_budget = MW_W'($urandom_range(9000, 2000));
        k.budget_min  = MW_W'($urandom_range(1500, 100));
        draw_sources(k);
        change(k);
      end
      3000:  set_src(SRC_TELEM);
      14000: begin
        draw_weights(k);
        change(k);
      end
      // a fallback and a return within a period, each step on the estimate and its offset
      18000: set_src(SRC_EST);
      18000 + 300: set_src(SRC_TELEM);
      // a rejoin at a floor, ending around an estimate pulse
      20000: start_rejoin();
      // exit and quick re-entry, with the credit possibly still in force, and a new limit
      24000: begin
        k.mode[MODE_PWRCAP] = 1'b0;
        change(k);
      end
      24000 + 16 * 2: begin
        k.mode[MODE_PWRCAP] = 1'b1;
        k.pwr_limit = limit_away(k.pwr_limit);
        change(k);
      end
      30000: set_src(SRC_EST);

      // a switch while the mean of a whole period is converted, and one in a period end cycle
      33000: set_src(SRC_TELEM, 3);
      34600: set_src(SRC_EST, 0);
      // switches that drop the step of an est_valid a few cycles earlier
      36200: set_src(SRC_TELEM, 8);
      37800: set_src(SRC_EST, 12);
      39400: set_src(SRC_NONE);
      41000: set_src(SRC_TELEM);
      44000: begin
        k.kp = GAIN_W'($urandom_range(16'hFFFF, 16'h0000));
        k.ki = GAIN_W'($urandom_range(16'h4000, 16'h0100));
        k.budget_step = BSTEP_W'($urandom_range(4095, 1));
        draw_sources(k);
        change(k);
      end
      46000: set_src(SRC_NONE);
      46000 + 200: set_src(SRC_TELEM);
      48000: start_rejoin();
      50000: begin
        k.budget_min = MW_W'($urandom_range(9000, 4000));
        change(k);
      end
      // long exit with a weight whose peak lies above the full-scale refill, so the credit leaves
      // force only when the budget reaches full scale
      54000: begin
        k.mode = 4'($urandom_range(15)) & ~4'b0100;
        k.ew_act = WEIGHT_W'($urandom_range(16'hFFFF, 51200));
        k.budget_step = BSTEP_W'($urandom_range(4095, 200));
        change(k);
      end
      // an entry with a new limit in the cycle of an estimate pulse
      60000: begin
        k.mode = 4'($urandom_range(15)) | 4'b0100;
        k.pwr_limit = limit_away(k.pwr_limit);
        k.budget_min = MW_W'($urandom_range(1500, 100));
        k.budget_max = MW_W'($urandom_range(12000, 3000));
        draw_weights(k);
        change(k);
        entry_at_est = 1'b1;
      end
      // BUDGET_MIN above BUDGET_MAX, which only the sanitizer keeps out of the active set
      64000: begin
        k.budget_min = MW_W'($urandom_range(12000, 6000));
        k.budget_max = MW_W'($urandom_range(5000, 1000));
        change(k);
      end
      // a fallback that drops the step of an est_valid one to five cycles earlier
      66000: begin
        set_src(SRC_EST);
        switch_after_est = $urandom_range(5, 1);
      end
      67000: begin
        k.budget_min = MW_W'($urandom_range(1500, 100));
        k.budget_max = MW_W'($urandom_range(16'hFFFF, 12000));
        change(k);
      end
      70000: begin
        k.ki = 16'h0800;
        k.kp = 16'h0100;
        k.budget_max = 16'hFFFF;
        k.budget_step = BSTEP_W'($urandom_range(64, 1));
        change(k);
      end
      72000: start_rejoin();
      // exit while a step is in progress, re-entry a few buckets later
      76000: begin
        set_src(SRC_TELEM);
        exit_after_switch = 1'b1;
      end
      // the re-entry sets a new limit, and a source switch in the entry cycle starts a step there
      76000 + 16 * 8: begin
        k.mode[MODE_PWRCAP] = 1'b1;
        k.pwr_limit = limit_away(k.pwr_limit);
        change(k);
        set_src(SRC_EST);
      end
      77000: set_src(SRC_TELEM);
      82000: set_src(SRC_NONE);
      84000: begin
        k.safe_budget = MW_W'($urandom_range(20000, 500));
        change(k);
      end
      86000: set_src(SRC_TELEM);
      default: begin
        // random steps of the limit
        if (c >= next_limit_step && !cfg_pending) begin
          k.pwr_limit = limit_near(0.2 + 0.9 * real'($urandom_range(100)) / 100.0);
          change(k);
          next_limit_step = c + $urandom_range(9000, 3000);
        end
      end
    endcase
  endtask

  // LOG: every cycle's inputs and the outputs of the same cycle, taken mid-cycle
  task automatic write_header();
    $fwrite(fd, "cycle,commit,mode,bucket_len,src,src_switch,est_valid,period_end,bucket_end,");
    $fwrite(fd, "pwr_raw,pwr_mw,est_mw,est_cmd_mw,est_recip,limit,sp_step,kp,ki,");
    $fwrite(fd, "budget_min,budget_max,safe_budget,budget_step,depth,ew_act,ew_rd,ew_wr,");
    $fwrite(fd, "credit_held,emergency,pool_limit,rejoin,in_use,");
    for (int d = 0; d < NUM_DIMMS; d++) $fwrite(fd, "step%0d,", d);
    for (int i = 0; i < NUM_SUBCH * NUM_RANKS; i++) $fwrite(fd, "cfg_rank%0d,", i);
    for (int s = 0; s < NUM_SUBCH; s++) $fwrite(fd, "cfg_subch%0d,", s);
    $fwrite(fd, "cfg_chan,");
    for (int s = 0; s < NUM_SUBCH; s++) $fwrite(fd, "cfg_rd%0d,cfg_wr%0d,", s, s);
    $fwrite(fd, "ramp_act,ramp_rate,emer_act,emer_rd,emer_wr,");
    for (int i = 0; i < THERM_STEPS; i++) $fwrite(fd, "therm_act%0d,therm_rd%0d,therm_wr%0d,", i, i, i);
    $fwrite(fd, "update,budget,loop_in_force,safe,refill,in_force,meas_mw,meas_valid,meas_bound,");
    for (int i = 0; i < NUM_SUBCH * NUM_RANKS; i++) $fwrite(fd, "rank%0d,", i);
    for (int s = 0; s < NUM_SUBCH; s++) $fwrite(fd, "subch%0d,", s);
    $fwrite(fd, "chan");
    for (int s = 0; s < NUM_SUBCH; s++) $fwrite(fd, ",rd%0d,wr%0d", s, s);
    $fwrite(fd, "\n");
  endtask

  task automatic write_row();
    cfg_t k = cfg_if.cfg;
    $fwrite(fd, "%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,", cycle, cfg_if.commit, k.mode, k.bucket_len,
            int'(telem_if.pwr_src), telem_if.src_switch, energy_if.est_valid, cfg_if.period_end, cfg_if.bucket_end);
    $fwrite(fd, "%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,", telem_if.pwr_raw, telem_if.pwr_mw, energy_if.est_mw,
            energy_if.est_cmd_mw, k.est_recip, k.pwr_limit, k.setpoint_step, k.kp, k.ki);
    $fwrite(fd, "%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,", k.budget_min, k.budget_max, k.safe_budget, k.budget_step,
            k.credit_depth, k.ew_act, k.ew_rd, k.ew_wr);
    $fwrite(fd, "%0d,%0d,%0d,%0d,%0d,", ecredit_if.credit_held, therm_if.emergency, pool_if.limit,
            pool_if.rejoin, pool_if.in_use);
    for (int d = 0; d < NUM_DIMMS; d++) $fwrite(fd, "%0d,", therm_if.step[d]);
    for (int s = 0; s < NUM_SUBCH; s++) for (int r = 0; r < NUM_RANKS; r++) $fwrite(fd, "%0d,", k.rank_act_limit[s][r]);
    for (int s = 0; s < NUM_SUBCH; s++) $fwrite(fd, "%0d,", k.subch_act_limit[s]);
    $fwrite(fd, "%0d,", k.chan_act_limit);
    for (int s = 0; s < NUM_SUBCH; s++) $fwrite(fd, "%0d,%0d,", k.rd_rate[s], k.wr_rate[s]);
    $fwrite(fd, "%0d,%0d,%0d,%0d,%0d,", k.ramp_act, k.ramp_rate, k.emer_act_limit, k.emer_rd_rate, k.emer_wr_rate);
    for (int i = 0; i < THERM_STEPS; i++)
      $fwrite(fd, "%0d,%0d,%0d,", k.therm_act_limit[i], k.therm_rd_rate[i], k.therm_wr_rate[i]);
    $fwrite(fd, "%0d,%0d,%0d,%0d,%0d,%0d,", loop_if.update, loop_if.budget, loop_if.in_force, loop_if.safe,
            ecredit_if.refill, ecredit_if.in_force);
    $fwrite(fd, "%0d,%0d,%0d,", pool_if.meas_mw, pool_if.meas_valid, pool_if.bound);
    for (int s = 0; s < NUM_SUBCH; s++)
      for (int r = 0; r < NUM_RANKS; r++) $fwrite(fd, "%0d,", limit_if.rank_act_limit[s][r]);
    for (int s = 0; s < NUM_SUBCH; s++) $fwrite(fd, "%0d,", limit_if.subch_act_limit[s]);
    $fwrite(fd, "%0d", limit_if.chan_act_limit);
    for (int s = 0; s < NUM_SUBCH; s++) $fwrite(fd, ",%0d,%0d", limit_if.rd_rate[s], limit_if.wr_rate[s]);
    $fwrite(fd, "\n");
  endtask

  int updates;
  always @(negedge clk) begin
    if (rst_n && cycle >= 1) begin
      budget_seen = loop_if.budget;
      write_row();
      if (loop_if.update === 1'b1) updates++;
      if ($isunknown(
              {
                loop_if.budget,
                loop_if.update,
                loop_if.in_force,
                loop_if.safe,
                ecredit_if.refill,
                ecredit_if.in_force,
                pool_if.meas_mw,
                pool_if.meas_valid,
                pool_if.bound,
                limit_if.rank_act_limit,
                limit_if.subch_act_limit,
                limit_if.chan_act_limit,
                limit_if.rd_rate,
                limit_if.wr_rate
              }
          )) begin
        if (tq_tb_pkg::report(errors, 10)) $display("ERROR cycle=%0d loop outputs unknown", cycle);
      end
      if (cycle == run_cycles) begin
        $fclose(fd);
        $display("INFO loopchk seed=%0d plant_bg=%0.0f tau=%0.0f noise=%0.0f interval=%0d..%0d period=%0d updates=%0d",
                 seed, plant_bg, plant_tau, noise_mw, interval_min, interval_max, period, updates);
        foreach (delays[d])
        $display("INFO loopchk est_valid %0d cycles after the period end: %0d periods", d, delays[d]);
        foreach (held_kinds[h]) $display("INFO loopchk withhold pattern %s: %0d periods", h.name(), held_kinds[h]);
        if (updates < 40) begin
          errors++;
          $display("ERROR only %0d loop updates", updates);
        end
        if (errors != 0) $fatal(1, "FAIL loopchk seed=%0d errors=%0d", seed, errors);
        $display("DONE loopchk seed=%0d", seed);
        $finish;
      end
    end
  end
endmodule
