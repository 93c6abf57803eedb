module tb_loopchk;
  import tq_pkg::*;

  // CLOCK, RESET AND SEED
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int unsigned seed = 1;
  string log_path = "loopchk.csv";
  longint cycle;  // 1 is the first cycle with rst_n high
  int errors;

  // UNIT UNDER TEST
  tq_cfg_if cfg_if ();
  tq_telem_if telem_if ();
  tq_energy_if energy_if ();
  tq_therm_if therm_if ();
  tq_limit_if limit_if ();
  tq_loop_if loop_if ();

  tq_cap_loop dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_if   (cfg_if),
      .telem_if (telem_if),
      .energy_if(energy_if),
      .therm_if (therm_if),
      .limit_if (limit_if),
      .loop_if  (loop_if)
  );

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
      c.rd_rate[s] = 10'd512;
      c.wr_rate[s] = 10'd512;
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
    c.kp = 16'h0400;
    c.ki = 16'h0100;
    c.setpoint_step = 16'd500;
    c.safe_frac = 16'h4000;
    c.frac_min = 16'h0800;
    c.frac_max = 16'hFFFF;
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

  // PLANT: BOARD POWER FOLLOWS THE APPLIED FRACTION
  real plant_mw, plant_bg, plant_gain, plant_tau, noise_mw;
  real period_sum, smooth_mw;
  logic [FRAC_W-1:0] frac_seen = '1;
  int period_cycles;
  int interval_min, interval_max;
  longint next_sample;

  // SCHEDULE
  longint period;
  int est_delay = -1;  // cycles from a period end to est_valid, drawn per period when negative
  longint next_est = -1;
  int delays[int];
  longint run_cycles = 72000;
  cfg_t next_cfg;
  bit cfg_pending;
  pwr_src_e src_next;
  bit src_pending;
  longint src_phase;  // cycle of the period for the switch, or -1 for any cycle clear of the ends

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
  bit [1:0] prev_src;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("log=%s", log_path));
    process::self().srandom(seed);

    period = 256 * (4 + (seed - 1) % 3);
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("est_delay=%d", est_delay));

    plant_bg = 1200.0 + real'($urandom_range(800));
    plant_gain = 2000.0 + real'($urandom_range(3000));
    plant_tau = 100.0 + real'($urandom_range(400));
    noise_mw = real'($urandom_range(20));
    interval_min = $urandom_range(96, 16);
    interval_max = interval_min + $urandom_range(96, 0);
    plant_mw = plant_bg + plant_gain;
    smooth_mw = plant_mw;

    cfg_if.cfg = reset_cfg();
    cfg_if.commit = 1'b0;
    cfg_if.bucket_end = 1'b0;
    cfg_if.window_end = 1'b0;
    cfg_if.period_end = 1'b0;
    cfg_if.bucket = '0;
    telem_if.pwr_valid = 1'b0;
    telem_if.pwr_mw = '0;
    telem_if.pwr_raw = '0;
    telem_if.pwr_src = SRC_NONE;
    telem_if.src_switch = 1'b0;
    telem_if.temp_valid = '0;
    telem_if.temp = '0;
    telem_if.temp_raw = '0;
    telem_if.temp_lost = '0;
    telem_if.pt_reject = '0;
    telem_if.tt_reject = '0;
    telem_if.fallback = 1'b0;
    energy_if.est_valid = 1'b0;
    energy_if.est_mw = '0;
    therm_if.emergency = 1'b0;
    therm_if.emergency_rise = 1'b0;
    therm_if.step = '0;
    therm_if.step_change = '0;
    therm_if.pd_req = '0;

    fd = $fopen(log_path, "w");
    if (fd == 0) $fatal(1, "FAIL loopchk: cannot write %s", log_path);
    $fdisplay(fd, "cycle,mode,src,src_switch,est_valid,period_end,pwr_raw,pwr_mw,est_mw,est_recip,limit,sp_step,kp,ki,frac_min,frac_max,safe_frac,rate_step,bucket_end,update,frac");

    // inputs change just after a rising edge and hold for the cycle
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      cycle++;
      drive(cycle);
      @(posedge clk);
    end
  end

  task automatic drive(longint c);
    cfg_t k = cfg_if.cfg;
    int bucket_len = int'(k.bucket_len);

    // timebase
    cfg_if.bucket_end <= (c % bucket_len) == 0;
    cfg_if.period_end <= (c % period) == 0;
    cfg_if.window_end <= (c % (16 * bucket_len)) == 0;
    cfg_if.bucket <= 4'((c - 1) / bucket_len);

    // plant, first order toward background plus a share of the gain
    plant_mw += (plant_bg + plant_gain * real'(frac_seen) / 65536.0 - plant_mw) / plant_tau;
    period_sum += plant_mw;
    period_cycles++;

    // telemetry power, raw and held at once, smoothed late
    telem_if.pwr_valid <= 1'b0;
    if (c >= next_sample) begin
      real v = plant_mw + noise_mw * gauss();
      if (v < 0.0) v = 0.0;
      next_sample = c + $urandom_range(interval_max, interval_min);
      telem_if.pwr_raw <= MW_W'(longint'(v));
      smooth_mw += (v - smooth_mw) / 8.0;
      telem_if.pwr_valid <= 1'b1;
      telem_if.pwr_mw <= MW_W'(longint'(smooth_mw));
    end

    // The block's estimator answers 11 cycles after the period end. The mean is ready from the
    // sixth, so 5 and 6 are drawn often to pin that edge down.
    if (c % period == 0) begin
      int d = est_delay;
      if (d < 0) begin
        int pick = $urandom_range(99);
        d = pick < 20 ? 5 : pick < 45 ? 6 : $urandom_range(11, 7);
      end
      next_est = c + d;
      if (delays.exists(d)) delays[d]++;
      else delays[d] = 1;
    end
    energy_if.est_valid <= 1'b0;
    if (c == next_est && k.mode[MODE_PWRCAP]) begin
      energy_if.est_valid <= 1'b1;
      energy_if.est_mw <= MW_W'(longint'(period_sum / real'(period_cycles) * 1.03));
      period_sum = 0.0;
      period_cycles = 0;
    end

    // configuration and source schedule
    cfg_if.commit <= 1'b0;
    telem_if.src_switch <= 1'b0;
    schedule(c);
    if (cfg_pending && clear_of_period(c)) begin
      cfg_if.cfg <= next_cfg;
      cfg_if.commit <= 1'b1;
      cfg_pending = 1'b0;
    end
    if (src_pending && (src_phase < 0 ? clear_of_period(c) : c % period == src_phase)) begin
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

  // Segments: entry from safe, limit steps down and up, fallback and return, switches next to a
  // period end, safe level, gain change and a clipping FRAC_MIN
  task automatic schedule(longint c);
    cfg_t k = cfg_pending ? next_cfg : cfg_if.cfg;
    case (c)
      // the setpoint takes PWR_LIMIT only while MODE bit 2 is clear, so the limit goes first
      600: begin
        k.pwr_limit = MW_W'(int'(plant_bg + 0.8 * plant_gain));
        change(k);
      end
      1000: begin
        k.mode = 4'h4;
        k.bucket_len = 9'd16;
        k.est_period = 20'(period);
        k.est_recip = 32'((64'd1 << 32) / 64'(period));
        k.setpoint_step = MW_W'($urandom_range(600, 100));
        k.kp = GAIN_W'($urandom_range(16'hFFFF, 16'h1000));
        k.ki = GAIN_W'($urandom_range(16'hFFFF, 16'h2000));
        k.ramp_rate = RATE_W'($urandom_range(64, 4));
        k.safe_frac = FRAC_W'($urandom_range(16'hC000, 16'h2000));
        k.frac_min = FRAC_W'($urandom_range(16'h1000, 16'h0100));
        change(k);
      end
      3000: set_src(SRC_TELEM);
      20000: begin
        k.pwr_limit = MW_W'(int'(plant_bg + 0.35 * plant_gain));
        change(k);
      end
      32000: begin
        k.pwr_limit = MW_W'(int'(plant_bg + 0.65 * plant_gain));
        k.frac_max = FRAC_W'($urandom_range(16'hFFFF, 16'hA000));
        change(k);
      end
      42000: set_src(SRC_EST);

      // a switch while the mean of a whole period is converted, and one in a period end cycle
      45000: set_src(SRC_TELEM, 3);
      47000: set_src(SRC_EST, 0);
      50000: set_src(SRC_NONE);
      53000: set_src(SRC_TELEM);
      58000: begin
        k.kp = GAIN_W'($urandom_range(16'hFFFF, 16'h0100));
        k.ki = GAIN_W'($urandom_range(16'hFFFF, 16'h0100));
        k.pwr_limit = MW_W'(int'(plant_bg + 0.2 * plant_gain));
        change(k);
      end
      64000: begin
        k.frac_min = FRAC_W'($urandom_range(16'h9000, 16'h5000));
        change(k);
      end
      68000: set_src(SRC_EST);
      default: ;
    endcase
  endtask

  // LOG: every cycle's inputs and the outputs of the same cycle, taken mid-cycle
  int updates;
  always @(negedge clk) begin
    if (rst_n && cycle >= 1) begin
      cfg_t k;
      k = cfg_if.cfg;
      frac_seen = loop_if.frac;
      $fdisplay(fd, "%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d",
                cycle, k.mode[MODE_PWRCAP], int'(telem_if.pwr_src), telem_if.src_switch, energy_if.est_valid,
                cfg_if.period_end, telem_if.pwr_raw, telem_if.pwr_mw, energy_if.est_mw, k.est_recip,
                k.pwr_limit, k.setpoint_step, k.kp, k.ki, k.frac_min, k.frac_max, k.safe_frac, k.ramp_rate,
                cfg_if.bucket_end, loop_if.update, loop_if.frac);
      if (loop_if.update === 1'b1) updates++;
      if ($isunknown(loop_if.frac) || $isunknown(loop_if.update)) begin
        errors++;
        $display("ERROR cycle=%0d loop outputs unknown", cycle);
      end
      if (cycle == run_cycles) begin
        $fclose(fd);
        $display("INFO loopchk seed=%0d plant_bg=%0.0f plant_gain=%0.0f tau=%0.0f noise=%0.0f interval=%0d..%0d period=%0d updates=%0d",
                 seed, plant_bg, plant_gain, plant_tau, noise_mw, interval_min, interval_max, period, updates);
        foreach (delays[d]) $display("INFO loopchk est_valid %0d cycles after the period end: %0d periods", d, delays[d]);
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
