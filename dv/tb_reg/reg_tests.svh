// COMMON STEPS

function bit [11:0] random_shadow();
  return model.shadow_addrs[$urandom_range(0, model.shadow_addrs.size() - 1)];
endfunction

// A RANK_ACT_LIMIT slot with a rank in this build
function int random_rank_slot();
  int slot;
  do slot = $urandom_range(0, 7); while (!tq_reg_model::slot_has_rank(slot));
  return slot;
endfunction

// A TENANT_ACT_LIMIT of a tenant this build has
function bit [11:0] random_tenant_limit();
  return REG_TENANT_ACT_LIMIT0 + 12'(4 * $urandom_range(0, NUM_TENANTS - 1));
endfunction

function bit [11:0] random_register();
  bit [11:0] a;
  do a = model.order[$urandom_range(0, model.order.size() - 1)]; while (model.is_stats(a));
  return a;
endfunction

// Samples irq_o once the last write has had two cycles to reach it
task check_irq(bit expected, string what);
  idle(2);
  @(negedge tb.clk);
  check(tb.irq === expected, $sformatf("irq_o expected %0d seen %0d %s", expected, tb.irq, what));
  @(posedge tb.clk);
endtask

// Leaves INT_ENABLE at the given value with every INT_STATUS cause cleared
task arm_irq(bit [31:0] enable);
  wr(REG_INT_STATUS, 32'h3FFF);
  wr(REG_INT_ENABLE, enable);
endtask

// Waits until a request made now leaves at least gap cycles to the next bucket end. A gap of
// 66 or more puts the copy on that bucket end whatever the sanitizing time.
task place_request(int gap);
  while (first_end_from(tb.cycle + 3) - (tb.cycle + 1) < gap) agent.idle();
endtask

// Checks the copy cycle of a commit requested at cycle req, seen through irq_o
task finish_timed(longint req, int rises_before, int len_before, output longint copy);
  longint rise;
  while (tb.irq_rises == rises_before && tb.cycle < req + 64 + len_before + 32) agent.idle();
  if (tb.irq_rises == rises_before) begin
    fail($sformatf("commit requested at cycle %0d: no COMMIT_DONE irq within %0d cycles", req,
                   64 + len_before + 32));
    copy = -1;
    model.complete();
    timebase_valid = 0;
    return;
  end
  rise = tb.irq_rise_cycle;

  if (irq_delay < 0) begin
    for (int d = 1; d <= 2; d++)
      if (is_bucket_end(rise - d) && rise - d >= req + 2) irq_delay = d;
    check(irq_delay > 0,
          $sformatf("commit requested at cycle %0d: irq rose at cycle %0d, not 1 or 2 cycles after a bucket end (buckets of %0d from cycle %0d)",
                    req, rise, bucket_len, bucket_start));
    if (irq_delay < 0) irq_delay = 1;
    $display("INFO %s seed=%0d: irq_o rises %0d cycles after the copy", test, seed, irq_delay);
  end
  copy = rise - irq_delay;

  if (timebase_valid) begin
    check(is_bucket_end(copy),
          $sformatf("commit requested at cycle %0d copied at cycle %0d, not a bucket end (buckets of %0d from cycle %0d)",
                    req, copy, bucket_len, bucket_start));
    check(copy <= first_end_from(req + 66),
          $sformatf("commit requested at cycle %0d copied at cycle %0d, after the first bucket end %0d past 64 sanitizing cycles",
                    req, copy, first_end_from(req + 66)));
  end
  check(copy >= req + 2 && copy <= req + 64 + len_before,
        $sformatf("commit requested at cycle %0d copied at cycle %0d, outside 2 to 64 + BUCKET_LEN (%0d) cycles",
                  req, copy, len_before));
  model.complete();
  bucket_start = copy + 1;
  bucket_len = model.active_bucket_len();
  timebase_valid = 1;
endtask

// Commit with CTRL, STATUS and one active register polled until the copy. INT_ENABLE must hold
// COMMIT_DONE only and INT_STATUS.COMMIT_DONE must be clear.
task timed_commit(bit [11:0] watch, output longint copy);
  bit [11:0] addrs[3] = '{REG_CTRL, REG_STATUS, watch};
  poll_t polls[$];
  poll_t p;
  longint req;
  int rises = tb.irq_rises;
  int len = bucket_len;
  bit [31:0] old_value, new_value, data;
  bit err;
  bit done = 0;
  int extra = 0;

  @(negedge tb.clk);
  check(tb.irq === 1'b0, "irq_o high before a timed commit");
  @(posedge tb.clk);
  old_value = model.value[watch];
  wr(REG_CTRL, 32'h1);
  req = tb.cycle - 1;
  new_value = watch == REG_EST_RECIP ? model.next_set.recip :
              model.next_set.value[tq_reg_model::ix(watch - 12'h400)];

  while (extra < 2 && tb.cycle < req + 64 + len + 32) begin
    foreach (addrs[k]) begin
      agent.read(addrs[k], data, err);
      checks++;
      if (err) fail($sformatf("poll of %s got PSLVERR", reg_name(addrs[k])));
      p.access = tb.cycle - 1;
      p.addr = addrs[k];
      p.data = data;
      polls.push_back(p);
      if (addrs[k] == REG_CTRL && !data[0]) done = 1;
    end
    if (done) extra++;
  end
  check(done, $sformatf("CTRL.COMMIT still 1 %0d cycles after the request at cycle %0d",
                        tb.cycle - req, req));

  finish_timed(req, rises, len, copy);
  if (copy < 0) return;

  // Reads see the old state up to the copy cycle and the new state two cycles after it
  foreach (polls[i]) begin
    bit [31:0] expect_old = polls[i].addr == watch ? old_value : 32'h1;
    bit [31:0] expect_new = polls[i].addr == watch ? new_value : 32'h0;
    bit [31:0] seen = polls[i].addr == watch ? polls[i].data : {31'h0, polls[i].data[0]};
    if (polls[i].access <= copy)
      check(seen == expect_old,
            $sformatf("%s read at cycle %0d, before the copy at %0d: expected 0x%08h seen 0x%08h",
                      reg_name(polls[i].addr), polls[i].access, copy, expect_old, seen));
    else if (polls[i].access >= copy + 2)
      check(seen == expect_new,
            $sformatf("%s read at cycle %0d, after the copy at %0d: expected 0x%08h seen 0x%08h",
                      reg_name(polls[i].addr), polls[i].access, copy, expect_new, seen));
  end
endtask

// SHADOW STIMULUS

// Largest of the activate, read and write weights of the stimulus
function int heaviest_weight();
  int w = get_field(12'h1E4, 0, 16);
  if (get_field(12'h1E4, 16, 16) > w) w = get_field(12'h1E4, 16, 16);
  if (get_field(12'h1E8, 0, 16) > w) w = get_field(12'h1E8, 0, 16);
  return w;
endfunction

function int field_max(int width);
  return (64'h1 << width) - 1;
endfunction

function int near(int value, int width);
  int v = value + $urandom_range(0, 2) - 1;
  if (v < 0) v = 0;
  if (v > field_max(width)) v = field_max(width);
  return v;
endfunction

// Field values biased towards zero, the field maximum, the physical ceilings and the edges
// of each rule
task random_stim();
  int bucket, trrd_s, trrd_l, tfaw, c, w;

  stim_from_reset();
  foreach (model.shadow_fields[i]) begin
    field_t f = model.shadow_fields[i];
    int top = field_max(f.width);
    int v;
    int edges[$];
    bucket = get_field(12'h104, 0, 9);
    bucket = bucket < 4 ? 4 : bucket > 256 ? 256 : bucket;
    w = 16 * bucket;
    trrd_s = get_field(12'h10C, 8, 8);
    trrd_s = trrd_s < 8 ? 8 : trrd_s;
    trrd_l = get_field(12'h10C, 16, 8);
    trrd_l = trrd_l < trrd_s ? trrd_s : trrd_l;
    tfaw = get_field(12'h10C, 0, 8);
    tfaw = tfaw < trrd_l ? trrd_l : tfaw;
    c = tq_reg_model::ceiling(bucket, tfaw);

    if (f.reg_name == "WINDOW") edges = '{4, 256, 16, 64};
    else if (f.reg_name == "EST_PERIOD") edges = '{w, 16 * w, 20'hFFFFF, 20'hFFFFF - w};
    else if (f.reg_name == "TIMING") edges = '{8, 13, 32, 255};
    else if (f.name == "LIMIT" && f.reg_name != "PWR_LIMIT") edges = '{1, c, 2 * c, 4 * c};
    else if (f.reg_name == "MIN_SHARE") edges = '{1, 8, c};
    else if (f.name inside {"RATE", "RD_RATE", "WR_RATE"}) edges = '{1, 512};
    else if (f.reg_name == "CREDIT_CFG" && f.name == "DEPTH") edges = '{4 * heaviest_weight()};
    else if (f.name == "DEPTH") edges = '{2};
    else if (f.reg_name == "STARVE_BOUND") edges = '{16};
    else if (f.name == "TREFI") edges = '{64};
    else if (f.name inside {"POSTPONE", "PULLIN"}) edges = '{1, 8};
    else if (f.name == "SAFE_STEP") edges = '{4};
    else if (f.name == "ROUND") edges = '{8};
    else if (f.name == "LEASE") edges = '{8, 128};
    else if (f.name == "FLOOR") edges = '{get_field(12'h1AC, 0, 16)};
    else if (f.reg_name == "RH_HOT") edges = '{1, get_field(12'h16C, 16, 9)};
    else edges = '{1};

    case ($urandom_range(0, 9))
      0: v = 0;
      1: v = top;
      2: v = f.reset;
      3, 4: v = near(edges[$urandom_range(0, edges.size() - 1)], f.width);
      5: v = $urandom_range(1, 16);
      default: v = $urandom() & top;
    endcase
    set_field(f.addr, f.lsb, f.width, v);
  end

  // Inconsistent pairs
  if ($urandom_range(0, 2) == 0) set_field(12'h10C, 16, 8, near(get_field(12'h10C, 8, 8), 8));
  if ($urandom_range(0, 2) == 0) set_field(12'h10C, 0, 8, near(get_field(12'h10C, 16, 8), 8));
  if ($urandom_range(0, 2) == 0)
    for (int i = 0; i < 2; i++) set_field(12'h130 + 4 * i, 0, 16, near(get_field(12'h138, 0, 16), 16));
  if ($urandom_range(0, 2) == 0)
    for (int i = 0; i < 8; i++)
      set_field(12'h110 + 4 * i, 0, 16, near(get_field(12'h130 + 4 * (i / 4), 0, 16), 16));
  if ($urandom_range(0, 2) == 0)
    set_field(12'h13C, 0, 16, near(get_field(12'h110 + 4 * $urandom_range(0, 7), 0, 16), 16));
  if ($urandom_range(0, 2) == 0)
    set_field(12'h13C, 0, 16, near(get_field(12'h130 + 4 * $urandom_range(0, 1), 0, 16) / 4, 16));
  if ($urandom_range(0, 2) == 0) set_field(12'h13C, 0, 16, near(get_field(12'h138, 0, 16) / 8, 16));
  if ($urandom_range(0, 2) == 0) begin
    int rate = get_field(12'h140 + 4 * $urandom_range(0, 3), 0, 10);
    if (rate > 0) set_field(12'h160, 0, 16, near((1024 + rate - 1) / rate, 16));
  end
  if ($urandom_range(0, 2) == 0) set_field(12'h16C, 16, 9, near(get_field(12'h16C, 0, 9), 9));
  if ($urandom_range(0, 2) == 0) set_field(12'h170, 0, 9, near(get_field(12'h16C, 16, 9), 9));
  if ($urandom_range(0, 2) == 0)
    for (int i = 1; i < 4; i++) set_field(12'h178 + 4 * i, 0, 16, near(get_field(12'h174 + 4 * i, 0, 16), 16));
  if ($urandom_range(0, 2) == 0) set_field(12'h1B8, 0, 16, near(get_field(12'h1B8, 16, 16), 16));
  if ($urandom_range(0, 2) == 0)
    set_field(12'h1B4, 16, 16, near(get_field(12'h1B8, $urandom_range(0, 1) * 16, 16), 16));
  if ($urandom_range(0, 2) == 0) set_field(12'h1FC, 0, 20, near(4 * heaviest_weight(), 20));
  if ($urandom_range(0, 2) == 0) set_field(12'h1C0, 0, 16, near(get_field(12'h1C0, 16, 16), 16));
  if ($urandom_range(0, 2) == 0) set_field(12'h1D4, 0, 16, near(get_field(12'h1D4, 16, 16), 16));
  if ($urandom_range(0, 2) == 0) set_field(12'h208, 0, 16, near(get_field(12'h1AC, 0, 16), 16));
  if ($urandom_range(0, 2) == 0) set_field(12'h20C, 0, 20, near(get_field(12'h210, 0, 16), 20));
  if ($urandom_range(0, 2) == 0) set_field(12'h23C, 0, 9, near(get_field(12'h16C, 16, 9), 9));
  if ($urandom_range(0, 2) == 0) begin
    set_field(REG_MODE, MODE_BUDGET, 1, 1);
    for (int u = 0; u < NUM_TENANTS; u++)
      set_field(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), 0, 16, near(get_field(12'h138, 0, 16), 16));
  end

  // The previous-plus-one rule of THERM_UP is left unexercised at the signed maximum
  for (int i = 0; i < 4; i++)
    if (get_field(12'h178 + 4 * i, 0, 16) inside {[16'h7FF0 : 16'h7FFF]})
      set_field(12'h178 + 4 * i, 0, 16, get_field(12'h178 + 4 * i, 0, 16) - 16'h10);
endtask

// Reset values with one rule broken on purpose
task directed_stim(rule_e rule);
  int c = tq_reg_model::ceiling(64, 32);  // ceiling at the reset TIMING and WINDOW
  stim_from_reset();
  case (rule)
    RULE_BUCKET_LOW: set_field(12'h104, 0, 9, $urandom_range(0, 3));
    RULE_BUCKET_HIGH: set_field(12'h104, 0, 9, $urandom_range(257, 511));
    RULE_TRRD_S_LOW: set_field(12'h10C, 8, 8, $urandom_range(0, 7));
    RULE_TRRD_L_LOW: begin
      set_field(12'h10C, 8, 8, 20);
      set_field(12'h10C, 16, 8, $urandom_range(0, 19));
    end
    RULE_TFAW_LOW: set_field(12'h10C, 0, 8, $urandom_range(0, 12));
    RULE_PERIOD_ZERO: set_field(12'h108, 0, 20, 0);
    RULE_PERIOD_ROUND: set_field(12'h108, 0, 20, 1024 * $urandom_range(1, 1000) + $urandom_range(1, 1023));
    RULE_PERIOD_TOP: set_field(12'h108, 0, 20, $urandom_range(20'hFFC01, 20'hFFFFF));
    RULE_CHAN_ZERO: set_field(12'h138, 0, 16, 0);
    RULE_CHAN_CEIL: set_field(12'h138, 0, 16, $urandom_range(4 * c + 1, 16'hFFFF));
    RULE_SUBCH_ZERO: set_field(12'h130 + 4 * $urandom_range(0, 1), 0, 16, 0);
    RULE_SUBCH_CEIL: set_field(12'h130 + 4 * $urandom_range(0, 1), 0, 16, 2 * c + 1);
    RULE_SUBCH_CHAN: set_field(12'h138, 0, 16, $urandom_range(1, 2047));
    RULE_RANK_ZERO: set_field(12'h110 + 4 * random_rank_slot(), 0, 16, 0);
    RULE_RANK_CEIL: set_field(12'h110 + 4 * random_rank_slot(), 0, 16, $urandom_range(c + 1, 16'hFFFF));
    RULE_RANK_SUBCH: set_field(12'h130 + 4 * $urandom_range(0, 1), 0, 16, $urandom_range(1, 1023));
    RULE_SHARE_ZERO: set_field(12'h13C, 0, 16, 0);
    RULE_SHARE_RANK: set_field(12'h13C, 0, 16, $urandom_range(1025, 16'hFFFF));
    RULE_CAP_RATE_ZERO: set_field(12'h140 + 4 * $urandom_range(0, 3), 0, 10, 0);
    RULE_CAP_RATE_HIGH: set_field(12'h140 + 4 * $urandom_range(0, 3), 0, 10, $urandom_range(513, 1023));
    RULE_CAP_DEPTH_LOW: set_field(12'h140 + 4 * $urandom_range(0, 3), 16, 10, $urandom_range(0, 1));
    RULE_RAMP_ZERO:
      if ($urandom_range(0, 1)) set_field(12'h150, 0, 16, 0);
      else set_field(12'h150, 16, 10, 0);
    RULE_EMER_ACT_ZERO: set_field(12'h158, 0, 16, 0);
    RULE_EMER_ACT_CEIL: set_field(12'h158, 0, 16, c + 1);
    RULE_EMER_RATE_ZERO: set_field(12'h15C, $urandom_range(0, 1) * 16, 10, 0);
    RULE_EMER_RATE_HIGH: set_field(12'h15C, $urandom_range(0, 1) * 16, 10, $urandom_range(513, 1023));
    RULE_STARVE_LOW: set_field(12'h160, 0, 16, $urandom_range(0, 15));
    RULE_TREFI_LOW: set_field(12'h164, 0, 16, $urandom_range(0, 63));
    RULE_POSTPONE_ZERO: set_field(12'h164, 16, 4, 0);
    RULE_POSTPONE_HIGH: set_field(12'h164, 16, 4, $urandom_range(9, 15));
    RULE_PULLIN_HIGH: set_field(12'h164, 20, 4, $urandom_range(9, 15));
    RULE_PULLIN_TIMEOUT_ZERO: set_field(12'h168, 0, 16, 0);
    RULE_RAAIMT_ZERO: set_field(12'h16C, 0, 9, 0);
    RULE_RAAMMT_LOW: begin
      set_field(12'h16C, 0, 9, 200);
      set_field(12'h16C, 16, 9, $urandom_range(0, 199));
    end
    RULE_REF_DEC_HIGH: set_field(12'h170, 0, 9, $urandom_range(97, 511));
    RULE_THERM_UP_ORDER: begin
      int k = $urandom_range(1, 3);
      set_field(12'h178 + 4 * k, 0, 16, get_field(12'h174 + 4 * k, 0, 16) - $urandom_range(0, 3));
    end
    RULE_SAFE_STEP_HIGH: set_field(12'h188, 16, 3, $urandom_range(5, 7));
    RULE_THERM_ACT_ZERO: set_field(12'h18C + 4 * $urandom_range(0, 3), 0, 16, 0);
    RULE_THERM_ACT_CEIL: set_field(12'h18C + 4 * $urandom_range(0, 3), 0, 16, c + 1);
    RULE_THERM_RATE_ZERO: set_field(12'h19C + 4 * $urandom_range(0, 3), $urandom_range(0, 1) * 16, 10, 0);
    RULE_THERM_RATE_HIGH:
      set_field(12'h19C + 4 * $urandom_range(0, 3), $urandom_range(0, 1) * 16, 10, $urandom_range(513, 1023));
    RULE_PWR_LIMIT_ZERO: set_field(12'h1AC, 0, 16, 0);
    RULE_SETPOINT_ZERO: set_field(12'h1B4, 0, 16, 0);
    RULE_BUDGET_MAX_ZERO: set_field(12'h1B8, 16, 16, 0);
    RULE_BUDGET_MIN_HIGH: begin
      set_field(12'h1B8, 16, 16, 16'h8000);
      set_field(12'h1B8, 0, 16, $urandom_range(16'h8001, 16'hFFFF));
    end
    RULE_SAFE_BUDGET_LOW: set_field(12'h1B4, 16, 16, $urandom_range(0, 255));
    RULE_SAFE_BUDGET_HIGH: begin
      set_field(12'h1B8, 16, 16, 16'h3000);
      set_field(12'h1B4, 16, 16, $urandom_range(16'h3001, 16'hFFFF));
    end
    RULE_PT_MIN_HIGH: set_field(12'h1C0, 0, 16, $urandom_range(60001, 16'hFFFF));
    RULE_PT_SLEW_ZERO: set_field(12'h1C4, 0, 16, 0);
    RULE_PT_TIMING_ZERO:
      if ($urandom_range(0, 1)) set_field(12'h1C8, 0, 16, 0);
      else set_field(12'h1C8, 16, 8, 0);
    RULE_PT_RUNS_ZERO: set_field(12'h1CC, $urandom_range(0, 1) * 8, 8, 0);
    RULE_TT_MIN_HIGH: set_field(12'h1D4, 0, 16, $urandom_range(16'h07D1, 16'h7FFF));
    RULE_TT_SLEW_ZERO: set_field(12'h1D8, 0, 16, 0);
    RULE_TT_TIMING_ZERO:
      if ($urandom_range(0, 1)) set_field(12'h1DC, 0, 16, 0);
      else set_field(12'h1DC, 16, 8, 0);
    RULE_TT_RUNS_ZERO: set_field(12'h1E0, $urandom_range(0, 1) * 8, 8, 0);
    RULE_PD_IDLE_ZERO: set_field(12'h1F8, 0, 16, 0);
    // either the depth below the reset weights or a heavy write weight above the reset depth
    RULE_CREDIT_DEPTH_LOW:
      if ($urandom_range(0, 1)) begin
        set_field(12'h1FC, 0, 20, $urandom_range(0, 4 * 2000 - 1));
      end else begin
        set_field(12'h1E8, 0, 16, $urandom_range(4097, 16'hFFFF));
        set_field(12'h1FC, 0, 20, $urandom_range(16384, 4 * get_field(12'h1E8, 0, 16) - 1));
      end
    RULE_BUDGET_STEP_ZERO: set_field(12'h1FC, 20, 12, 0);
    RULE_POOL_STEP_ZERO: set_field(12'h204, 0, 13, 0);
    // a floor above the limit, or above a limit that its own rule raises from 0 to 1
    RULE_POOL_FLOOR_HIGH:
      if ($urandom_range(0, 1)) begin
        set_field(12'h208, 0, 16, $urandom_range(20001, 16'hFFFF));
      end else begin
        set_field(12'h1AC, 0, 16, 0);
        set_field(12'h208, 0, 16, $urandom_range(2, 16'hFFFF));
      end
    RULE_POOL_BORROW_ZERO: set_field(12'h208, 16, 13, 0);
    RULE_POOL_ROUND_LOW: set_field(12'h210, 0, 16, $urandom_range(0, 7));
    // a lease below the round, or below a round that its own rule raises to 8
    RULE_POOL_LEASE_LOW:
      if ($urandom_range(0, 1)) begin
        set_field(12'h20C, 0, 20, $urandom_range(0, 127));
      end else begin
        set_field(12'h210, 0, 16, $urandom_range(0, 7));
        set_field(12'h20C, 0, 20, $urandom_range(0, 7));
      end
    // a subchannel limit of 8 to 8 x ranks - 1 leaves room for shares below the reset MIN_SHARE of 8
    RULE_SHARE_SUBCH:
      set_field(12'h130 + 4 * $urandom_range(0, 1), 0, 16, $urandom_range(8, 8 * NUM_RANKS - 1));
    // such a channel limit fits the subchannel shares but not those of every rank of the channel
    RULE_SHARE_CHAN: set_field(12'h138, 0, 16, $urandom_range(8 * NUM_RANKS, 8 * NUM_RANKS_TOTAL - 1));
    RULE_TENANT_ZERO: set_field(random_tenant_limit(), 0, 16, 0);
    RULE_TENANT_CEIL: set_field(random_tenant_limit(), 0, 16, $urandom_range(4 * c + 1, 16'hFFFF));
    // under the static budget, a tenant limit above a channel limit that its own rules keep
    RULE_TENANT_CHAN: begin
      set_field(REG_MODE, MODE_BUDGET, 1, 1);
      set_field(12'h138, 0, 16, $urandom_range(8 * NUM_RANKS_TOTAL, 4 * c - 1));
      set_field(random_tenant_limit(), 0, 16, $urandom_range(get_field(12'h138, 0, 16) + 1, 4 * c));
    end
    RULE_RH_HOT_ZERO: set_field(12'h23C, 0, 9, 0);
    RULE_RH_GAP_ZERO: set_field(12'h240, 0, 16, 0);
    RULE_RH_BURST_ZERO: set_field(12'h244, 0, 8, 0);
    // at or above RAAMMT, the reset one or a lower one
    RULE_RH_HOT_MMT:
      if ($urandom_range(0, 1)) begin
        set_field(12'h23C, 0, 9, $urandom_range(96, 511));
      end else begin
        set_field(12'h16C, 16, 9, $urandom_range(32, 63));
        set_field(12'h170, 0, 9, 16);
      end
    RULE_STARVE_CAP: begin
      int rate = $urandom_range(1, 8 * NUM_RANKS);
      int floor = (256 * NUM_RANKS + rate - 1) / rate;
      set_field(12'h140 + 4 * $urandom_range(0, 3), 0, 10, rate);
      set_field(12'h160, 0, 16, $urandom_range(16, floor - 1));
    end
    default: ;
  endcase
endtask

// Clears the clamp record now and then, so both fresh and sticky flags are compared
task clear_some();
  if ($urandom_range(0, 1)) wr(REG_CLAMP_FLAGS0, $urandom());
  if ($urandom_range(0, 1)) wr(REG_CLAMP_FLAGS1, $urandom());
  if ($urandom_range(0, 1)) wr(REG_CLAMP_FLAGS2, $urandom());
  if ($urandom_range(0, 2) == 0) wr(REG_CLAMP_COUNT, $urandom());
  if ($urandom_range(0, 1)) wr(REG_INT_STATUS, 32'h3);
endtask

// Commits the stimulus set and compares the whole active set, the flags and the shadows
task commit_and_compare();
  load_stim();
  do_commit();
  check_active();
  foreach (model.shadow_addrs[i]) rd_check(model.shadow_addrs[i]);
endtask

// REG_RESET

task test_reg_reset();
  int moved = 0;

  check_all();

  // Move every writable register away from its reset value
  foreach (model.shadow_addrs[i]) stim[tq_reg_model::ix(model.shadow_addrs[i])] = $urandom();
  load_stim();
  wr(REG_INT_ENABLE, 32'h3FF);
  do_commit();
  model.forget_dynamic();
  check_all();
  foreach (model.order[i])
    if (!model.is_stats(model.order[i]) &&
        model.value[model.order[i]] != model.reset_value(model.order[i])) moved++;
  check(moved > 100, $sformatf("only %0d registers left their reset value", moved));
  check_irq(1, "with COMMIT_DONE set and enabled");

  // Reset with a commit pending and the interrupt raised
  wr(REG_CTRL, 32'h1);
  reset_dut($urandom_range(1, 16));
  check_all();
  check_irq(0, "after reset");
endtask

// REG_ACCESS

task test_reg_access();
  bit [11:0] rw_regs[$];
  bit [31:0] data;

  model.forget_dynamic();
  foreach (model.shadow_addrs[i]) rw_regs.push_back(model.shadow_addrs[i]);
  rw_regs.push_back(REG_INT_ENABLE);
  rw_regs.push_back(REG_TENANT_INT_ENABLE);

  // Read sweep outside the statistics block
  for (int a = 0; a < 4096; a += 4)
    if (!model.is_stats(a)) rd_check(a);

  // Misaligned reads and writes
  foreach (model.order[i]) begin
    bit [11:0] a = model.order[i];
    if (model.is_stats(a)) continue;
    a[1:0] = $urandom_range(1, 3);
    rd_check(a);
    wr(a, $urandom());
    if (a == 12'h005 || a == 12'h006 || a == 12'h007) wr(a, 32'hFFFF_FFFF);
  end
  check_all();

  // Read-write with full strobes
  foreach (rw_regs[i]) begin
    wr(rw_regs[i], $urandom());
    rd_check(rw_regs[i]);
  end
  foreach (rw_regs[i]) wr(rw_regs[i], 32'hFFFF_FFFF);
  check_all();
  foreach (rw_regs[i]) wr(rw_regs[i], 32'h0);
  check_all();

  // Every strobe pattern
  for (int strb = 0; strb < 16; strb++)
    foreach (rw_regs[i]) begin
      wr(rw_regs[i], $urandom(), strb[3:0]);
      rd_check(rw_regs[i]);
    end

  // Reads at every PPROT, privileged writes with the other PPROT bits set
  for (int prot = 0; prot < 8; prot++) begin
    agent.read_prot = prot[2:0];
    rd_check(random_register());
    rd_check(random_shadow());
  end
  agent.read_prot = 3'b001;
  for (int prot = 1; prot < 8; prot += 2) begin
    bit [11:0] a = random_shadow();
    wr(a, $urandom(), 4'hF, prot[2:0]);
    rd_check(a);
  end

  // Unprivileged writes change nothing
  foreach (model.order[i]) begin
    bit [11:0] a = model.order[i];
    if (model.is_stats(a) || model.desc[a].acc == ACC_RO) continue;
    wr(a, $urandom() | 32'h1, 4'hF, {$urandom_range(0, 3) == 0 ? 2'b00 : 2'($urandom()), 1'b0});
  end
  check_all();

  // Writes to read-only registers change nothing
  foreach (model.order[i]) begin
    bit [11:0] a = model.order[i];
    if (model.is_stats(a) || model.desc[a].acc != ACC_RO) continue;
    wr(a, ~model.value[a]);
    wr(a, ~model.value[a], 4'($urandom_range(1, 14)));
    wr(a, ~model.value[a], 4'hF, 3'b000);
  end
  check_all();

  // Unmapped writes
  for (int a = 0; a < 4096; a += 4)
    if (!model.is_stats(a) && !model.mapped(a)) wr(a, $urandom());
  check_all();

  // W1S: only a 1 in bit 0 with its strobe requests a commit
  wr(REG_MODE, 32'h5);
  wr(REG_CTRL, 32'h0);
  wr(REG_CTRL, 32'hFFFF_FFFE);
  wr(REG_CTRL, 32'h1, 4'b1110);
  wr(REG_CTRL, 32'h1, 4'hF, 3'b000);
  idle(64 + model.active_bucket_len() + 16);
  check_active();
  wr(REG_CTRL, 32'hFFFF_FFFF, 4'b0001);
  rd_check(REG_CTRL);
  rd_check(REG_STATUS);
  begin
    bit err;
    longint start = tb.cycle;
    do agent.read(REG_CTRL, data, err); while (data[0] && tb.cycle - start < 64 + 256 + 16);
    check(!data[0], "commit requested with strobe 0001 did not complete");
    model.complete();
    check_active();
  end

  // W1C: a commit of an all-zero set raises most clamp flags
  foreach (model.shadow_addrs[i]) stim[tq_reg_model::ix(model.shadow_addrs[i])] = 0;
  load_stim();
  do_commit();
  check_active();
  repeat (32) begin
    bit [11:0] a = $urandom_range(0, 2) == 0 ? REG_CLAMP_FLAGS0 :
                   $urandom_range(0, 2) == 0 ? REG_CLAMP_FLAGS2 :
                   $urandom_range(0, 1) ? REG_CLAMP_FLAGS1 : REG_INT_STATUS;
    wr(a, $urandom() & $urandom(), 4'($urandom()));
    rd_check(a);
    if ($urandom_range(0, 3) == 0) begin
      wr(a, $urandom(), 4'hF, 3'b000);
      rd_check(a);
    end
  end
  do_commit();
  wr(REG_CLAMP_FLAGS0, 32'hFFFF_FFFF);
  wr(REG_CLAMP_FLAGS1, 32'hFFFF_FFFF);
  wr(REG_CLAMP_FLAGS2, 32'hFFFF_FFFF);
  wr(REG_INT_STATUS, 32'h3);
  check_active();

  // WC: any enabled byte of a write clears
  wr(REG_CLAMP_COUNT, $urandom(), 4'hF, 3'b010);
  rd_check(REG_CLAMP_COUNT);
  wr(REG_CLAMP_COUNT, $urandom(), 4'h0);
  rd_check(REG_CLAMP_COUNT);
  wr(REG_CLAMP_COUNT, 32'h0);
  rd_check(REG_CLAMP_COUNT);
  do_commit();
  rd_check(REG_CLAMP_COUNT);
  wr(REG_CLAMP_COUNT, 32'h0, 4'b1110);
  rd_check(REG_CLAMP_COUNT);
  wr(REG_CLAMP_COUNT, 32'h0, 4'b0001);
  rd_check(REG_CLAMP_COUNT);
  check_all();

  check_absent();
endtask

// Registers and clamp flags of the rank slots with no rank read zero and ignore writes. A commit
// of zero rank limits clamps every present rank and must leave the absent flags clear.
task check_absent();
  int seen = 0;
  bit [31:0] data;
  bit err;

  foreach (model.order[i]) begin
    bit [11:0] a = model.order[i];
    if (!tq_reg_model::absent(a)) continue;
    seen++;
    for (int k = 0; k < 3; k++) begin
      wr(a, k == 0 ? 32'hFFFF_FFFF : $urandom() | 32'h1, k == 2 ? 4'($urandom_range(1, 15)) : 4'hF);
      rd(a, data);
      check(data == 0, $sformatf("%s of an absent rank reads 0x%08h after a write", reg_name(a), data));
    end
  end

  for (int i = 0; i < 8; i++) wr(12'h110 + 4 * i, 32'h0);
  wr(REG_CLAMP_FLAGS0, 32'hFFFF_FFFF);
  do_commit();
  check_active();
  agent.read(REG_CLAMP_FLAGS0, data, err);
  check((64'(data) & tq_reg_model::absent_flags()) == 0 &&
        ((64'(data) | tq_reg_model::absent_flags()) >> tq_pkg::CLF_RANK_LIMIT0 & 64'hFF) == 64'hFF,
        $sformatf("CLAMP_FLAGS0 reads 0x%08h after zero rank limits, absent flags 0x%016h", data,
                  tq_reg_model::absent_flags()));

  // Per absent slot: RANK_ACT_LIMIT and its active copy, three WITHHELD kinds and RH_WITHHELD
  check(seen == 6 * tq_reg_model::num_absent(),
        $sformatf("%0d registers of absent ranks in the map, expected %0d", seen,
                  6 * tq_reg_model::num_absent()));
  $display("INFO %s seed=%0d: %0d registers of absent ranks checked", test, seed, seen);

  check_absent_tenants();
endtask

// The same for tenants the build does not have: their limits, active limits, TENANT_WITHHELD and
// TENANT_SUM read zero after writes, and a commit of zero limits flags only present tenants
task check_absent_tenants();
  int seen = 0;
  bit [31:0] data;
  bit err;

  foreach (model.order[i]) begin
    bit [11:0] a = model.order[i];
    if (!tq_reg_model::absent_tenant(a)) continue;
    seen++;
    for (int k = 0; k < 3; k++) begin
      wr(a, k == 0 ? 32'hFFFF_FFFF : $urandom() | 32'h1, k == 2 ? 4'($urandom_range(1, 15)) : 4'hF);
      rd(a, data);
      check(data == 0, $sformatf("%s of an absent tenant reads 0x%08h after a write", reg_name(a),
                                 data));
    end
  end

  wr(REG_TENANT_INT_ENABLE, 32'hFFFF_FFFF);
  rd(REG_TENANT_INT_ENABLE, data);
  check(data == (32'h1 << NUM_TENANTS) - 1,
        $sformatf("TENANT_INT_ENABLE reads 0x%08h after all ones with %0d tenants", data,
                  NUM_TENANTS));
  wr(REG_TENANT_INT_ENABLE, 32'h0);

  for (int u = 0; u < 8; u++) wr(REG_TENANT_ACT_LIMIT0 + 12'(4 * u), 32'h0);
  wr(REG_CLAMP_FLAGS1, 32'hFFFF_FFFF);
  do_commit();
  check_active();
  agent.read(REG_CLAMP_FLAGS1, data, err);
  for (int u = 0; u < 8; u++)
    check(data[CLF_TENANT_LIMIT0 - 32 + u] == tq_reg_model::slot_has_tenant(u),
          $sformatf("CLAMP_FLAGS1 reads 0x%08h after zero tenant limits with %0d tenants", data,
                    NUM_TENANTS));

  check(seen == 4 * tq_reg_model::num_absent_tenants(),
        $sformatf("%0d registers of absent tenants in the map, expected %0d", seen,
                  4 * tq_reg_model::num_absent_tenants()));
  $display("INFO %s seed=%0d: %0d registers of absent tenants checked", test, seed, seen);
endtask

// REG_CREDIT

// Reads a register and returns its first access cycle
task read_at(bit [11:0] addr, output bit [31:0] data, output longint first);
  bit err;
  agent.read(addr, data, err);
  first = tb.cycle - 1 - agent.last_wait;
  checks++;
  if (err) fail($sformatf("read of %s got PSLVERR", reg_name(addr)));
endtask

// Offers one all-bank refresh, an exempt class that the credit charges by EW_REF.AB
task offer_refab(int s, int rank);
  tb.sched_valid <= '0;
  tb.sched_valid[s][0] <= 1'b1;
  tb.sched_ca0[s][0] <= CA_W'(1 << CA_REF_NOT_RFM) | CA_W'(5'b10011);
  tb.sched_ca1[s][0] <= '0;
  tb.sched_cs[s][0] <= RANK_W'(rank);
  tb.sched_slot[s][0] <= SLOT_W'($urandom());
  @(posedge tb.clk);
  tb.sched_valid <= '0;
endtask

// Credit level in pJ in cycle x, for a full credit charged once with the first cycle that
// shows the charge at charged and a constant refill (1/16 pJ per cycle)
function longint level_after(longint x, longint charged, int depth, int weight, int refill);
  longint c;
  if (x < charged) return depth;
  c = 16 * longint'(depth) - 16 * longint'(weight) + (x - charged + 1) * refill;
  if (c > 16 * longint'(depth)) c = 16 * longint'(depth);
  return c >>> 4;
endfunction

// Budget in cycle x of a ramp from start to top by step in every bucket end after cycle copy
function int ramped(int start, int top, int step, longint copy, int bucket, longint x);
  longint ends = x > copy + 1 ? (x - copy - 1) / bucket : 0;
  longint v = start + ends * step;
  return v > top ? top : int'(v);
endfunction

localparam int CREDIT_SLACK = 3;  // cycles either side of the expected one that a readout may show
localparam int LOOP_LAG = 32;  // budget change to refill and in-force change

task test_reg_credit();
  int bucket = $urandom_range(16, 64);
  int budget_min = $urandom_range(1, 8);
  int safe = budget_min + $urandom_range(8, 40);
  int depth = $urandom_range(8000, 30000);
  int refill = 50 * safe;  // 1/16 pJ per cycle, A * 25 / 2^11 with A = SAFE_BUDGET << 12
  int full = (16 * refill > depth) ? 16 * refill : depth;  // the credit's cap at SAFE_BUDGET
  int weight = $urandom_range(full + 1000, 16'hFFFF);
  int entry_step = $urandom_range(1, 2);
  int exit_step = $urandom_range(256, 2048);
  int peak = 64 * 2000;  // four activates per cycle at the reset weights
  int threshold = (peak + 49) / 50;  // budget whose refill reaches the peak
  int v, level, prev;
  longint copy, a, prev_a, limit;
  bit [31:0] data;

  model.forget_dynamic();
  $display("INFO %s seed=%0d: BUCKET_LEN %0d BUDGET_MIN %0d SAFE_BUDGET %0d DEPTH %0d EW_REF.AB %0d steps %0d %0d",
           test, seed, bucket, budget_min, safe, depth, weight, entry_step, exit_step);

  // Power cap with no source: the request is SAFE_BUDGET. The period outlasts the test, so the
  // estimate never becomes usable.
  arm_irq(32'h2);
  wr(REG_WINDOW, bucket);
  wr(REG_EST_PERIOD, 20'hFFFFF);
  wr(REG_PI_LIMITS, {16'hFFFF, 16'(budget_min)});
  wr(REG_PI_CFG, {16'(safe), 16'd500});
  wr(REG_CREDIT_CFG, {12'(entry_step), 20'(depth)});
  wr(REG_EW_REF, {16'd6000, 16'(weight)});
  wr(REG_MODE, 32'h4);
  timed_commit(12'h500, copy);

  read_at(REG_STATUS, data, a);
  check(data[3:2] == SRC_NONE,
        $sformatf("STATUS reads 0x%08h after the entry, the power source is not SRC_NONE", data));
  check(data[tq_reg_model::STATUS_IN_FORCE],
        $sformatf("STATUS reads 0x%08h after the entry, CREDIT_IN_FORCE clear", data));

  // Entry: no command energy, so the budget starts at BUDGET_MIN and rises by BUDGET_STEP in
  // every bucket end after the copy up to SAFE_BUDGET
  limit = tb.cycle + ((safe - budget_min) / entry_step + 4) * bucket + 64;
  do begin
    int lo, hi;
    read_at(REG_LOOP_BUDGET, data, a);
    v = data[15:0];
    lo = ramped(budget_min, safe, entry_step, copy, bucket, a);
    hi = ramped(budget_min, safe, entry_step, copy, bucket, a + 2);
    check(data[31:16] == 0 && v >= lo && v <= hi,
          $sformatf("LOOP_BUDGET reads 0x%08h at cycle %0d, expected %0d to %0d ramping from %0d to %0d by %0d from the copy at %0d",
                    data, a, lo, hi, budget_min, safe, entry_step, copy));
  end while (v != safe && tb.cycle < limit);
  check(v == safe, $sformatf("LOOP_BUDGET reads %0d at cycle %0d, SAFE_BUDGET %0d not reached", v, a, safe));
  check_active();

  // Fill: up by at most the refill of every cycle, capped at the larger of DEPTH and 256 cycles of
  // the refill
  prev = -1;
  prev_a = 0;
  limit = tb.cycle + 16 * full / refill + 256;
  do begin
    read_at(REG_CREDIT_LEVEL, data, a);
    level = int'(data);
    check(level >= 0 && level <= full && level >= prev &&
          (prev < 0 || 16 * longint'(level - prev) <= (a - prev_a + 2) * refill + 16),
          $sformatf("CREDIT_LEVEL reads %0d at cycle %0d after %0d at cycle %0d, filling to %0d by %0d/16 pJ a cycle",
                    level, a, prev, prev_a, full, refill));
    prev = level;
    prev_a = a;
  end while (level != full && tb.cycle < limit);
  check(level == full, $sformatf("CREDIT_LEVEL reads %0d at cycle %0d, the cap %0d not reached", level, a, full));

  // One refresh: the level drops by EW_REF.AB below zero and refills at the same rate
  begin
    int refreshes = tb.phy_refab;
    int lowest = full;
    longint charged, lo, hi;
    offer_refab($urandom_range(0, NUM_SUBCH - 1), $urandom_range(0, NUM_RANKS - 1));
    idle(8);
    check(tb.phy_refab == refreshes + 1, $sformatf("%0d all-bank refreshes reached the PHY, expected 1",
                                                tb.phy_refab - refreshes));
    // issue bus in the cycle before the PHY, charged one cycle later
    charged = tb.phy_refab_cycle + 1;
    limit = charged + 16 * longint'(weight) / refill + 256;
    do begin
      read_at(REG_CREDIT_LEVEL, data, a);
      level = int'(data);
      lo = full;
      hi = -(1 << 30);
      for (longint x = a + 1 - CREDIT_SLACK; x <= a + 1 + CREDIT_SLACK; x++) begin
        longint e = level_after(x, charged, full, weight, refill);
        if (e < lo) lo = e;
        if (e > hi) hi = e;
      end
      check(level >= lo && level <= hi,
            $sformatf("CREDIT_LEVEL reads %0d (0x%08h) at cycle %0d, expected %0d to %0d after a charge of %0d pJ first seen near cycle %0d",
                      level, data, a, lo, hi, weight, charged));
      if (level < lowest) lowest = level;
    end while (level != full && tb.cycle < limit);
    check(level == full, $sformatf("CREDIT_LEVEL reads %0d at cycle %0d, not back at the cap %0d", level, a, full));
    check(lowest < 0, $sformatf("CREDIT_LEVEL never read below zero after a charge of %0d pJ", weight));
    $display("MEASURED %s seed=%0d lowest_level=%0d charged_cycle=%0d refilled_by=%0d", test, seed, lowest,
             charged, a);
  end

  // Exit: the budget ramps to full scale by BUDGET_STEP per bucket; the credit stays in force,
  // full, until the refill reaches four activates per cycle, then reads zero
  begin
    int steps = (16'hFFFF - safe + exit_step - 1) / exit_step;
    longint full_at = -1, before_full = -1, last_below = -1, first_above = -1;
    longint last_on = -1, first_off = -1, last_full_level = -1, first_zero_level = -1;
    longint last_cap = 0;
    int k = 0;
    bit in_force;

    arm_irq(32'h2);
    wr(REG_CREDIT_CFG, {12'(exit_step), 20'(depth)});
    wr(REG_MODE, 32'h0);
    timed_commit(12'h500, copy);
    limit = copy + longint'(steps + 4) * bucket + 256;
    while (tb.cycle < limit && !(full_at >= 0 && first_off >= 0 && first_zero_level >= 0)) begin
      case (k++ % 3)
        0: begin
          int lo, hi;
          read_at(REG_LOOP_BUDGET, data, a);
          v = data[15:0];
          lo = ramped(safe, 16'hFFFF, exit_step, copy, bucket, a);
          hi = ramped(safe, 16'hFFFF, exit_step, copy, bucket, a + 2);
          check(data[31:16] == 0 && v >= lo && v <= hi,
                $sformatf("LOOP_BUDGET reads 0x%08h at cycle %0d, expected %0d to %0d ramping from %0d by %0d from the copy at %0d",
                          data, a, lo, hi, safe, exit_step, copy));
          if (v < threshold) last_below = a;
          else if (first_above < 0) first_above = a;
          if (v == 16'hFFFF && full_at < 0) full_at = a;
          if (v != 16'hFFFF) before_full = a;
        end
        1: begin
          read_at(REG_STATUS, data, a);
          in_force = data[tq_reg_model::STATUS_IN_FORCE];
          check(!(in_force && first_off >= 0),
                $sformatf("STATUS.CREDIT_IN_FORCE reads 1 at cycle %0d, after it read 0 at cycle %0d", a, first_off));
          if (in_force) last_on = a;
          else if (first_off < 0) first_off = a;
        end
        // With no traffic the credit sits at its cap, the larger of DEPTH and 256 cycles of the
        // refill, which rises with the ramped budget
        default: begin
          read_at(REG_CREDIT_LEVEL, data, a);
          check(data >= depth || data == 0,
                $sformatf("CREDIT_LEVEL reads %0d at cycle %0d while the budget ramps, expected %0d or more, or 0",
                          data, a, depth));
          check(data == 0 || data >= last_cap,
                $sformatf("CREDIT_LEVEL reads %0d at cycle %0d, below the %0d it read before while the budget rises",
                          data, a, last_cap));
          check(!(data != 0 && first_zero_level >= 0),
                $sformatf("CREDIT_LEVEL reads %0d at cycle %0d, after it read 0 at cycle %0d", data, a,
                          first_zero_level));
          if (data != 0) begin
            last_full_level = a;
            last_cap = data;
          end else if (first_zero_level < 0) first_zero_level = a;
        end
      endcase
    end
    $display("MEASURED %s seed=%0d copy=%0d budget_last_below_%0d=%0d first_above=%0d in_force_last_on=%0d first_off=%0d level_last_full=%0d first_zero=%0d budget_full=%0d",
             test, seed, copy, threshold, last_below, first_above, last_on, first_off, last_full_level,
             first_zero_level, full_at);
    check(full_at >= 0 && first_off >= 0 && first_zero_level >= 0,
          $sformatf("by cycle %0d: LOOP_BUDGET full scale at %0d, CREDIT_IN_FORCE clear at %0d, CREDIT_LEVEL zero at %0d",
                    limit, full_at, first_off, first_zero_level));
    check(first_off > last_below,
          $sformatf("CREDIT_IN_FORCE read 0 at cycle %0d, LOOP_BUDGET still below %0d at cycle %0d", first_off,
                    threshold, last_below));
    check(first_above < 0 || last_on <= first_above + LOOP_LAG,
          $sformatf("CREDIT_IN_FORCE read 1 at cycle %0d, LOOP_BUDGET reached %0d by cycle %0d", last_on, threshold,
                    first_above));
    check(first_zero_level > last_on - CREDIT_SLACK && last_full_level < first_off + CREDIT_SLACK,
          $sformatf("CREDIT_LEVEL full until %0d and zero from %0d, CREDIT_IN_FORCE 1 until %0d and 0 from %0d",
                    last_full_level, first_zero_level, last_on, first_off));
    // A reaches full scale at the bucket end that completes the last step
    check(full_at >= copy + longint'(steps) * bucket - CREDIT_SLACK - 1 &&
          before_full <= copy + longint'(steps) * bucket + CREDIT_SLACK,
          $sformatf("LOOP_BUDGET read full scale first at cycle %0d and below it at %0d, expected from cycle %0d (%0d steps of %0d cycles after the copy at %0d)",
                    full_at, before_full, copy + longint'(steps) * bucket, steps, bucket, copy));
  end
  check_active();
endtask

task test_reg_sanitize();
  int randoms = 48;

  model.forget_dynamic();

  // Each rule on purpose
  for (int r = 0; r < NUM_RULES; r++) begin
    directed_stim(rule_e'(r));
    commit_and_compare();
    check(model.next_set.rules[r], $sformatf("directed set for %s did not hit it", rule_e'(r)));
    clear_some();
  end

  // Four activates per tFAW set the ceiling below the window
  stim_from_reset();
  set_field(12'h10C, 0, 8, 255);
  begin
    int c = tq_reg_model::ceiling(64, 255);
    set_field(12'h110 + 4 * random_rank_slot(), 0, 16, c + 1);
    set_field(12'h110 + 4 * random_rank_slot(), 0, 16, c);
    set_field(12'h130, 0, 16, 2 * c + 1);
    set_field(12'h134, 0, 16, 2 * c);
    set_field(12'h138, 0, 16, 4 * c + 1);
    set_field(12'h158, 0, 16, c + 1);
    set_field(12'h18C, 0, 16, c + 1);
  end
  commit_and_compare();

  // Random sets
  repeat (randoms) begin
    random_stim();
    commit_and_compare();
    clear_some();
  end

  // A budget written to zero in the middle of a window
  for (int k = 0; k < 3; k++) begin
    bit [11:0] a = k == 0 ? 12'h138 : k == 1 ? 12'h130 + 4 * $urandom_range(0, 1) :
                   12'h110 + 4 * $urandom_range(0, 7);
    stim_from_reset();
    commit_and_compare();
    idle($urandom_range(0, 16 * 64));
    wr(a, 32'h0);
    do_commit();
    check_active();
  end

  for (int r = 0; r < NUM_RULES; r++)
    check(model.rules_seen[r], $sformatf("rule %s never hit", rule_e'(r)));
endtask

// REG_COMMIT

task test_reg_commit();
  longint copy, req;
  int rises, len;
  int lengths[$] = '{4, 256, 5, 17, 100, 64};

  model.forget_dynamic();

  // First commit: timing, CTRL and STATUS while pending, COMMIT_DONE and irq
  arm_irq(32'h2);
  check_irq(0, "with nothing pending");
  wr(REG_MODE, 32'h5);
  wr(REG_PD_IDLE, 777);
  timed_commit(12'h500, copy);
  check_irq(1, "after COMMIT_DONE");
  check_active();
  wr(REG_INT_STATUS, 32'h2);
  check_irq(0, "after COMMIT_DONE was cleared");

  // Clamping commit: CLAMP with COMMIT_DONE, each enable on its own
  wr(REG_WINDOW, 2);
  wr(REG_PD_IDLE, 0);
  timed_commit(12'h504, copy);
  check_active();
  wr(REG_INT_ENABLE, 32'h1);
  check_irq(1, "with CLAMP enabled");
  wr(REG_INT_STATUS, 32'h1);
  check_irq(0, "after CLAMP was cleared");
  wr(REG_INT_ENABLE, 32'h0);
  check_irq(0, "with nothing enabled");
  wr(REG_INT_ENABLE, 32'h2);
  check_irq(1, "with COMMIT_DONE enabled late");
  wr(REG_INT_STATUS, 32'h2, 4'hF, 3'b000);
  check_irq(1, "after an unprivileged clear");
  rd_check(REG_INT_STATUS);
  wr(REG_INT_STATUS, 32'h2);
  check_irq(0, "after COMMIT_DONE was cleared");

  // Commits under several bucket lengths, at random phases
  repeat (4) lengths.push_back($urandom_range(4, 256));
  lengths.push_back(256);
  foreach (lengths[i]) begin
    idle($urandom_range(0, 2 * bucket_len));
    arm_irq(32'h2);
    wr(REG_WINDOW, lengths[i]);
    if ($urandom_range(0, 1)) wr(REG_EST_PERIOD, $urandom());
    timed_commit(12'h504, copy);
    rd_check(REG_INT_STATUS);
    check_active();
  end

  // A request while pending is ignored, a write right after the request waits
  arm_irq(32'h2);
  wr(REG_MODE, 32'hA);
  place_request(66 + 16);
  rises = tb.irq_rises;
  len = bucket_len;
  wr(REG_CTRL, 32'h1);
  req = tb.cycle - 1;
  wr(REG_MODE, 32'h3);
  idle($urandom_range(0, 8));
  rd_check(REG_CTRL);
  wr(REG_CTRL, 32'h1);
  rd_check(REG_STATUS);
  rd_check(REG_MODE);
  finish_timed(req, rises, len, copy);
  check_active();
  rd_check(REG_MODE);
  wr(REG_INT_STATUS, 32'h2);
  rises = tb.irq_rises;
  idle(64 + bucket_len + 16);
  check(tb.irq_rises == rises, "a second commit followed a request made while one was pending");
  check_active();

  // APB writes in the copy cycle: the write and the commit both take effect. Each commit
  // clamps PD_IDLE alone, and the first one sets what the later writes try to clear.
  wr(REG_INT_ENABLE, 32'h0);
  wr(REG_EST_PERIOD, 16384);
  wr(REG_PD_IDLE, 0);
  for (int k = 0; k < 4; k++) begin
    longint target;
    case (k)
      1: rd_check(REG_INT_STATUS);
      2: rd_check(REG_CLAMP_FLAGS1);
      3: rd_check(REG_CLAMP_COUNT);
      default: ;
    endcase
    place_request(66 + $urandom_range(0, 64));
    wr(REG_CTRL, 32'h1);
    req = tb.cycle - 1;
    target = first_end_from(req + 2);
    idle_until(target - 1);
    case (k)
      0: wr(REG_MODE, 32'h6);
      1: wr(REG_INT_STATUS, 32'h2);
      2: wr(REG_CLAMP_FLAGS1, 32'h1000);
      default: wr(REG_CLAMP_COUNT, 32'h0);
    endcase
    model.complete();
    bucket_start = target + 1;
    rd_check(REG_CTRL);
    check_active();
    rd_check(REG_MODE);
  end
endtask

// REG_RESET_MID

// Starts a write to a shadow register and lowers rst_n in its setup or access phase. PREADY
// is low while rst_n is low, so the write never completes. An access follows in the first
// cycle after reset.
task reset_in_transfer(bit in_setup, bit first_is_write);
  bit [11:0] a = random_shadow();
  bit [31:0] v = ~model.reset_value(a);
  int hold = $urandom_range(1, 8);

  fork
    begin
      bit err;
      agent.write(a, v, err);
    end
  join_none
  if (!in_setup) @(posedge tb.clk);
  tb.rst_n <= 1'b0;
  repeat (hold) @(posedge tb.clk);
  agent.abort();
  while (agent.busy) @(posedge tb.clk);
  check(agent.last_aborted,
        $sformatf("write to %s completed although rst_n was low in its access phase",
                  reg_name(a)));
  release_reset();
  first_access(first_is_write);
  rd_check(a);
  check_all();
endtask

task first_access(bit is_write);
  if (is_write) begin
    bit [11:0] a = random_shadow();
    wr(a, $urandom());
    rd_check(a);
  end else begin
    rd_check($urandom_range(0, 1) ? REG_ID : random_shadow());
  end
endtask

task reset_in_commit(bit first_is_write);
  int hold = $urandom_range(1, 8);
  wr(REG_MODE, 32'h9);
  wr(REG_PD_IDLE, 0);
  wr(REG_WINDOW, 32'h8);
  place_request(40);
  wr(REG_CTRL, 32'h1);
  idle($urandom_range(0, 30));
  rd_check(REG_CTRL);
  tb.rst_n <= 1'b0;
  repeat (hold) @(posedge tb.clk);
  release_reset();
  first_access(first_is_write);
  check_all();
  model.forget_dynamic();
  idle(64 + 64 + 16);
  check_all();
endtask

task test_reg_reset_mid();
  longint copy;

  // Learn the irq delay and check the timebase from the initial reset
  arm_irq(32'h2);
  wr(REG_MODE, 32'h1);
  timed_commit(12'h500, copy);

  for (int round = 0; round < 9; round++) begin
    case (round % 3)
      0: reset_in_transfer(0, round % 2);
      1: reset_in_transfer(1, round % 2);
      default: reset_in_commit(round % 2);
    endcase
    model.forget_dynamic();
  end

  // The timebase restarts at reset
  arm_irq(32'h2);
  wr(REG_MODE, 32'h2);
  timed_commit(12'h500, copy);
  check_active();
endtask

// REG_STATS

// Offers single reserved one-cycle commands (CA[4:0] = H H H L L), which pass as UNKNOWN
task offer_unknown(int count);
  for (int i = 0; i < count; i++) begin
    int s = $urandom_range(0, 1);
    tb.sched_valid <= '0;
    tb.sched_valid[s][0] <= 1'b1;
    tb.sched_ca0[s][0] <= {9'($urandom()), 5'b00111};
    tb.sched_ca1[s][0] <= 14'($urandom());
    tb.sched_cs[s][0] <= 2'($urandom());
    tb.sched_slot[s][0] <= 3'($urandom());
    @(posedge tb.clk);
    tb.sched_valid <= '0;
    repeat ($urandom_range(0, 3)) @(posedge tb.clk);
  end
  repeat (16) @(posedge tb.clk);
endtask

task test_reg_stats();
  bit [11:0] counters[$];
  int offered = $urandom_range(20, 60);

  // Reset values, the ones the units update first. The log is checked on its own, because every
  // rank becomes urgent and both thermal steps go to SAFE_STEP right after reset.
  model.stat_known[REG_LOG_STATUS] = 0;
  model.stat_known[REG_LOG_DATA_LO] = 0;
  model.stat_known[REG_LOG_DATA_HI] = 0;
  rd_check(REG_LOOP_BUDGET);
  rd_check(REG_CREDIT_LEVEL);
  foreach (model.order[i])
    if (model.is_stats(model.order[i])) rd_check(model.order[i]);
  check_reset_log();

  // Holes in the block
  for (int a = STATS_BASE; a <= STATS_LAST; a += 4)
    if (!model.mapped(a)) begin
      rd_check(a);
      wr(a, $urandom());
    end

  // Counters that stay at zero with idle telemetry and exempt traffic
  model.forget_dynamic();
  foreach (model.order[i]) begin
    bit [11:0] a = model.order[i];
    if (model.is_stats(a) && model.desc[a].acc == ACC_RW && model.desc[a].dynamic != 0 &&
        a != 12'h890 && a != 12'h8B0) begin
      counters.push_back(a);
      model.set_stat(a, 0);
    end
  end

  // Read-only registers and the log index
  foreach (model.order[i]) begin
    bit [11:0] a = model.order[i];
    if (model.is_stats(a) && model.desc[a].acc == ACC_RO) wr(a, $urandom());
  end
  // No activate is offered and MODE.TENANT is clear, so the window sums and the at-limit flags stay
  // at zero, and a write of ones to the flags is taken
  for (int u = 0; u < 8; u++) begin
    model.set_stat(REG_TENANT_SUM0 + 12'(4 * u), 0);
    rd_check(REG_TENANT_SUM0 + 12'(4 * u));
  end
  model.set_stat(REG_TENANT_AT_LIMIT, 0);
  for (int strb = 0; strb < 16; strb += 5) begin
    wr(REG_TENANT_AT_LIMIT, 32'hFFFF_FFFF, strb[3:0]);
    rd_check(REG_TENANT_AT_LIMIT);
  end
  // Steering stays out of force without a commit, so no RAAMMT rise sets MMT_REACHED and the
  // settings in force keep their reset values
  model.set_stat(REG_RH_STATUS, 0);
  for (int strb = 0; strb < 2; strb++) begin
    wr(REG_RH_STATUS, 32'hFFFF_FFFF, strb[3:0]);
    rd_check(REG_RH_STATUS);
  end
  model.set_stat(REG_RH_FORCE, 32'h0040_0040);
  rd_check(REG_RH_FORCE);
  for (int s = 0; s < NUM_SUBCH; s++) rd_check(REG_RH_HOT_BANKS0 + 12'(4 * s));
  for (int strb = 0; strb < 16; strb++) begin
    wr(REG_LOG_INDEX, $urandom(), strb[3:0]);
    rd_check(REG_LOG_INDEX);
  end
  wr(REG_LOG_INDEX, 32'h3F, 4'hF, 3'b000);
  rd_check(REG_LOG_INDEX);

  // A write loads the strobed bytes of a counter
  foreach (counters[i]) begin
    wr(counters[i], $urandom(), 4'($urandom()));
    rd_check(counters[i]);
    wr(counters[i], 32'h0);
    rd_check(counters[i]);
  end

  // UNRECOGNIZED counts passed UNKNOWN commands
  tb.phy_unknown = 0;
  offer_unknown(offered);
  check(tb.phy_unknown == offered,
        $sformatf("%0d reserved commands offered, %0d reached the PHY", offered, tb.phy_unknown));
  model.set_stat(REG_UNRECOGNIZED, offered);
  rd_check(REG_UNRECOGNIZED);
  wr(REG_UNRECOGNIZED, 32'h0, 4'hF, 3'b000);
  rd_check(REG_UNRECOGNIZED);
  wr(REG_UNRECOGNIZED, 32'hFFFF_FFFF, 4'h0);
  rd_check(REG_UNRECOGNIZED);
  wr(REG_UNRECOGNIZED, 32'hFFFF_FFFF);
  rd_check(REG_UNRECOGNIZED);

  // One more event wraps the counter and raises COUNTER_WRAP
  arm_irq(32'h1 << INT_COUNTER_WRAP);
  offer_unknown(1);
  model.set_stat(REG_UNRECOGNIZED, 0);
  rd_check(REG_UNRECOGNIZED);
  check_irq(1'b1, "after UNRECOGNIZED wrapped");
  arm_irq(32'h0);
  foreach (counters[i]) rd_check(counters[i]);

  // Three wait states on every access of the block
  foreach (model.order[i])
    if (model.is_stats(model.order[i])) begin
      rd_check(model.order[i]);
      check(agent.last_wait == 3, $sformatf("read %s took %0d wait states, expected 3",
                                            reg_name(model.order[i]), agent.last_wait));
    end

  // A write with no strobe keeps the log, a write with any one strobe empties it
  for (int b = 0; b < 4; b++) begin
    reset_dut(2 + $urandom_range(0, 6));
    check_reset_log();
    wr(REG_LOG_STATUS, 32'hFFFF_FFFF, 4'h0);
    check(agent.last_wait == 3, $sformatf("write of LOG_STATUS took %0d wait states", agent.last_wait));
    check_reset_log();
    wr(REG_LOG_STATUS, 32'h0, 4'(1 << b));
    model.set_stat(REG_LOG_STATUS, 0);
    rd_check(REG_LOG_STATUS);
    wr(REG_LOG_INDEX, 32'h0);
    model.set_stat(REG_LOG_DATA_LO, 0);
    model.set_stat(REG_LOG_DATA_HI, 0);
    rd_check(REG_LOG_DATA_LO);
    rd_check(REG_LOG_DATA_HI);
  end
endtask

// With idle telemetry and no scheduler the log holds one urgent entry per rank (code 5, value 1,
// argument 4s + r) and two thermal step entries (code 4, value SAFE_STEP 4, one per DIMM)
task check_reset_log();
  bit [31:0] status, lo, hi;
  bit slverr;
  bit seen[int];
  int entries = NUM_RANKS_TOTAL + 2;
  idle(40);
  agent.read(REG_LOG_STATUS, status, slverr);
  check(!slverr && status == entries,
        $sformatf("LOG_STATUS after reset reads 0x%08h, expected %0d entries", status, entries));
  for (int i = 0; i < entries; i++) begin
    int code, arg, value;
    agent.write(REG_LOG_INDEX, i, slverr);
    agent.read(REG_LOG_DATA_LO, lo, slverr);
    agent.read(REG_LOG_DATA_HI, hi, slverr);
    code = hi[7:0];
    arg = hi[15:8];
    value = hi[31:16];
    check((code == 5 && arg < 8 && tq_reg_model::slot_has_rank(arg) && value == 1) ||
          (code == 4 && arg < 2 && value == 4),
          $sformatf("log entry %0d after reset reads %08h_%08h", i, hi, lo));
    check(!seen.exists(256 * code + arg), $sformatf("log entry %0d repeats code %0d arg %0d", i, code, arg));
    seen[256 * code + arg] = 1;
  end
  agent.write(REG_LOG_INDEX, entries, slverr);
  agent.read(REG_LOG_DATA_LO, lo, slverr);
  agent.read(REG_LOG_DATA_HI, hi, slverr);
  check(lo == 0 && hi == 0, $sformatf("log index %0d past COUNT reads %08h_%08h", entries, hi, lo));
  void'(model.write(REG_LOG_INDEX, entries));
endtask

// REG_POOL

localparam bit [11:0] POOL_EXPIRIES = REG_POOL_TOKENS + 12'h010;
localparam bit [11:0] POOL_REGENS = REG_POOL_TOKENS + 12'h014;

// Log entry of a code and value, searched over the whole log
task find_log(int code, int value, output bit found);
  bit [31:0] status, lo, hi;
  bit slverr;
  found = 0;
  agent.read(REG_LOG_STATUS, status, slverr);
  for (int i = 0; i < status[6:0] && !found; i++) begin
    agent.write(REG_LOG_INDEX, i, slverr);
    agent.read(REG_LOG_DATA_LO, lo, slverr);
    agent.read(REG_LOG_DATA_HI, hi, slverr);
    if (hi[7:0] == code && hi[15:8] == 0 && hi[31:16] == value) found = 1;
  end
  void'(model.write(REG_LOG_INDEX, 0));
  agent.write(REG_LOG_INDEX, 0, slverr);
endtask

// Polls a statistics register until it differs from old, and returns the cycle of the change
// as seen by the reads: after last_same and no later than first_new (both unit cycles).
task await_change(bit [11:0] addr, bit [31:0] old, longint limit, output bit [31:0] data,
                  output longint last_same, output longint first_new);
  longint a;
  last_same = -1;
  first_new = -1;
  do begin
    read_at(addr, data, a);
    if (data == old) last_same = a + 1;
    else first_new = a + 1;
  end while (data == old && tb.cycle < limit);
endtask

// Checks that the event of expected cycle e fell between two reads, with slack either side
function void check_when(string what, longint expected, longint last_same, longint first_new,
                         int slack = 3);
  check(first_new >= 0 && last_same < expected + slack && first_new >= expected - slack,
        $sformatf("%s seen between cycles %0d and %0d, expected at cycle %0d", what, last_same,
                  first_new, expected));
endfunction

// With issue the cycle a token was issued on a ring of one instance, it arrives every four
// cycles from three cycles later. An issue of -1 means no token.
task check_pool_counters(longint issue, int expiries, int regens);
  bit [31:0] data;
  longint a, tokens;
  read_at(REG_POOL_TOKENS, data, a);
  tokens = issue < 0 ? 0 : (a - issue) / 4;
  check(longint'(data) >= tokens - 2 && longint'(data) <= tokens + 2,
        $sformatf("POOL_TOKENS reads %0d at cycle %0d, expected %0d for a token issued at cycle %0d",
                  data, a, tokens, issue));
  for (int i = 1; i < 8; i++) begin
    int expected = i == 4 ? expiries : i == 5 ? regens : 0;
    read_at(REG_POOL_TOKENS + 12'(4 * i), data, a);
    check(data == expected, $sformatf("%s reads %0d at cycle %0d, expected %0d",
                                      reg_name(REG_POOL_TOKENS + 12'(4 * i)), data, a, expected));
  end
endtask

// The pool decides on a token in the cycle after it arrives and the statistics see it a cycle
// later, and a read returns the counts up to its first access cycle a, so a read counts the
// arrivals up to a - 2. On a ring of one instance the token arrives every four cycles from
// first_in on, so reads at every phase of the four pin the delay. The delays that fit every read
// are reported.
task check_token_timing(longint first_in, int reads);
  bit [31:0] data;
  longint a, at[$];
  int seen[$];
  bit fits[5];
  string fitting = "";
  bit [3:0] phases = 0;
  for (int i = 0; i < reads; i++) begin
    read_at(REG_POOL_TOKENS, data, a);
    at.push_back(a);
    seen.push_back(data);
    phases[(a - first_in) % 4] = 1'b1;
  end
  foreach (fits[k]) begin
    fits[k] = 1'b1;
    foreach (at[i]) begin
      longint last = at[i] - k;
      longint n = last < first_in ? 0 : (last - first_in) / 4 + 1;
      if (seen[i] != n) fits[k] = 1'b0;
    end
    if (fits[k]) fitting = {fitting, $sformatf(" %0d", k)};
  end
  $display("INFO %s seed=%0d: POOL_TOKENS timing, first arrival %0d, reads %0d, delays that fit:%s", test, seed,
           first_in, reads, fitting == "" ? " none" : fitting);
  check(phases == 4'b1111, $sformatf("the POOL_TOKENS reads covered the phases %b of the token's four cycles",
                                     phases));
  check(fits[2] && !fits[1] && !fits[3],
        $sformatf("POOL_TOKENS counts the arrivals up to a - 2 for a read with first access cycle a; delays that fit:%s",
                  fitting == "" ? " none" : fitting));
endtask

// Puts one flit on the ring input and returns the cycle it is there
task inject_flit(bit [31:0] flit, output longint at);
  @(posedge tb.clk);
  tb.inject_valid <= 1'b1;
  tb.inject_data <= flit;
  at = tb.cycle;
  @(posedge tb.clk);
  tb.inject_valid <= 1'b0;
endtask

// A disabled instance passes a flit unchanged four cycles after it arrives
task check_forwarded(string what, bit [31:0] flit, longint at, int flits_before);
  idle(8);
  check(tb.flits_out == flits_before + 1 && tb.flit_out_cycle == at + 4 && tb.flit_out_data == flit,
        $sformatf("%s 0x%08h in cycle %0d: %0d flits out, the last 0x%08h in cycle %0d", what, flit, at,
                  tb.flits_out - flits_before, tb.flit_out_data, tb.flit_out_cycle));
endtask

task test_reg_pool();
  int lease = $urandom_range(64, 400);
  int round = $urandom_range(8, 40);
  int limit = $urandom_range(1000, 30000);
  int rejoin_cycles = 1024 + 2 * 128;  // POOL_LEASE + 2 x POOL_ROUND at reset
  longint reset_cycle = first_cycle;
  longint copy, last_same, first_new, a, issue, first_out;
  bit [31:0] data, status;
  bit found, err;
  int tokens;

  $display("INFO %s seed=%0d: POOL_LEASE %0d POOL_ROUND %0d PWR_LIMIT %0d", test, seed, lease,
           round, limit);

  // Reset values while the instance rejoins: the limit is min(POOL_FLOOR, PWR_LIMIT) = 0
  rd_check(REG_POOL_STATUS);
  rd_check(REG_POOL_LIMIT);
  rd_check(REG_POOL_LOAN);
  for (int i = 0; i < 8; i++) rd_check(REG_POOL_TOKENS + 12'(4 * i));
  model.forget_dynamic();

  // With no token the instance leaves rejoin POOL_LEASE + 2 x POOL_ROUND cycles after reset
  await_change(REG_POOL_STATUS, 32'h10, reset_cycle + rejoin_cycles + 200, status, last_same,
               first_new);
  check(status == 0, $sformatf("POOL_STATUS reads 0x%08h after the rejoin, expected 0", status));
  check_when("end of the rejoin after reset", reset_cycle + rejoin_cycles + 2, last_same, first_new);
  read_at(REG_POOL_LIMIT, data, a);
  check(data == 20000, $sformatf("POOL_LIMIT reads %0d after the rejoin, expected PWR_LIMIT 20000", data));
  check_pool_counters(-1, 0, 0);

  // A limit and a floor above it, which the sanitizer clamps to the limit with flag 51
  arm_irq(32'h2);
  wr(REG_PWR_LIMIT, limit);
  wr(REG_POOL_BOUNDS, {16'd4000, 16'(limit + 1)});
  wr(REG_POOL_LEASE, lease);
  wr(REG_POOL_ROUND, round);
  timed_commit(12'h608, copy);
  check(model.next_set.flags[CLF_POOL_FLOOR], "POOL_FLOOR above PWR_LIMIT was not clamped");
  check_active();
  read_at(REG_POOL_LIMIT, data, a);
  check(data == limit, $sformatf("POOL_LIMIT reads %0d, expected the new PWR_LIMIT %0d", data, limit));

  // Enabled with no token and nothing borrowed: the lease runs out POOL_LEASE cycles after the
  // enabling commit and raises nothing
  arm_irq(32'h2);
  wr(REG_POOL_CTRL, 32'h1);
  timed_commit(12'h600, copy);
  wr(REG_INT_STATUS, 32'h2);
  wr(REG_INT_ENABLE, 32'h1 << INT_POOL_LEASE);
  idle_until(copy + 2 + lease + 16);
  read_at(POOL_EXPIRIES, data, a);
  check(data == 0, $sformatf("POOL_EXPIRIES reads %0d at cycle %0d after the lease ran out with no loan, expected 0",
                             data, a));
  check_irq(0, "with POOL_LEASE enabled after the lease ran out with no loan");
  agent.read(REG_INT_STATUS, status, err);
  check(!status[INT_POOL_LEASE] && !status[INT_POOL_REGEN],
        $sformatf("INT_STATUS reads 0x%03h after the lease ran out with no loan", status));
  find_log(7, 0, found);
  check(!found, "a log entry of code 7 for a lease that ran out with no loan");
  idle(lease + 2 * round + 16);
  check_pool_counters(-1, 0, 0);
  read_at(REG_POOL_STATUS, data, a);
  check(data == 0, $sformatf("POOL_STATUS reads 0x%08h while enabled with no loan", data));

  // Master on a ring of one instance: it drops tokens until its own issue, POOL_LEASE plus
  // 2 x POOL_ROUND after it became master, and then the token comes back every four cycles
  tb.ring_loop = 1'b1;
  arm_irq(32'h2);
  wr(REG_POOL_CTRL, 32'h3);
  tokens = tb.flits_out;
  timed_commit(12'h600, copy);
  wr(REG_INT_STATUS, 32'h2);
  wr(REG_INT_ENABLE, 32'h1 << INT_POOL_REGEN);
  issue = copy + 2 + lease + 2 * round;
  await_change(POOL_REGENS, 0, copy + lease + 2 * round + 200, data, last_same, first_new);
  check(data == 1, $sformatf("POOL_REGENS reads %0d, expected 1", data));
  check(tb.flits_out > tokens, "no token left the ring output after the issue");
  first_out = tb.flit_out_cycle - 4 * (tb.flits_out - tokens - 1);
  check(first_out == issue + 3, $sformatf("the issued token left in cycle %0d, expected %0d", first_out, issue + 3));
  check_when("token issue", first_out - 1, last_same, first_new);
  check_irq(1, "with POOL_REGEN enabled after a token issue");
  agent.read(REG_INT_STATUS, status, err);
  check(status[INT_POOL_REGEN] && !status[INT_POOL_LEASE],
        $sformatf("INT_STATUS reads 0x%03h after a token issue", status));
  find_log(8, 1, found);
  check(found, "no log entry of code 8 with value 1 for the token issue");
  find_log(7, 0, found);
  check(!found, "a log entry of code 7 after a master change with no loan");
  read_at(REG_POOL_STATUS, data, a);
  check(data == 1, $sformatf("POOL_STATUS reads 0x%08h after the issue, expected epoch 1", data));
  check_token_timing(first_out, 9);
  idle(64);
  // the lease runs out once more between becoming master and the issue, with no loan
  check_pool_counters(issue, 0, 1);
  check(tb.flits_out > 0, "no flit left the ring output");
  read_at(REG_POOL_LIMIT, data, a);
  check(data == limit, $sformatf("POOL_LIMIT reads %0d with nothing lent or borrowed, expected %0d",
                                 data, limit));
  read_at(REG_POOL_LOAN, data, a);
  check(data == 0, $sformatf("POOL_LOAN reads 0x%08h with the power cap off", data));

  // Disabled with no loan: no drain, the token is forwarded and leaves when the loop opens
  arm_irq(32'h2);
  wr(REG_POOL_CTRL, 32'h0);
  timed_commit(12'h600, copy);
  read_at(REG_POOL_STATUS, data, a);
  check(data[5:4] == 0, $sformatf("POOL_STATUS reads 0x%08h after disabling with no loan", data));
  tb.ring_loop = 1'b0;
  idle(16);
  tokens = tb.flits_out;
  idle(64);
  check(tb.flits_out == tokens, "flits left the ring output with nothing arriving");
  check_active();

  // After a reset the first token is dropped and the second ends the rejoin at once; disabled,
  // the instance forwards it and a flit of another type unchanged
  reset_dut($urandom_range(1, 8));
  begin
    bit [31:0] first = {FLIT_TOKEN, 4'($urandom()), 13'($urandom()), 13'($urandom())};
    bit [31:0] second = {FLIT_TOKEN, 4'($urandom()), 13'($urandom()), 13'($urandom())};
    bit [31:0] other = {2'($urandom_range(0, 1)) << 1, 30'($urandom())};
    longint at;
    idle(16);
    tokens = tb.flits_out;
    inject_flit(first, at);
    idle(8);
    check(tb.flits_out == tokens, $sformatf("first token 0x%08h after reset left the ring output", first));
    read_at(REG_POOL_STATUS, data, a);
    check(data[4], $sformatf("POOL_STATUS reads 0x%08h after the first token, expected REJOIN", data));
    inject_flit(second, at);
    check_forwarded("second token after reset", second, at, tokens);
    read_at(REG_POOL_STATUS, data, a);
    check(data == 0, $sformatf("POOL_STATUS reads 0x%08h after the second token, expected 0", data));
    read_at(REG_POOL_LIMIT, data, a);
    check(data == 20000, $sformatf("POOL_LIMIT reads %0d after the rejoin, expected 20000", data));
    inject_flit(other, at);
    check_forwarded("flit of type 0 or 2", other, at, tokens + 1);
    idle(8);
    for (int i = 0; i < 8; i++) begin
      int expected = i == 0 ? 2 : i == 6 || i == 7 ? 1 : 0;
      read_at(REG_POOL_TOKENS + 12'(4 * i), data, a);
      check(data == expected, $sformatf("%s reads %0d after two tokens and another flit, expected %0d",
                                        reg_name(REG_POOL_TOKENS + 12'(4 * i)), data, expected));
    end
    check(first_cycle + rejoin_cycles > tb.cycle, "the rejoin tokens came too late to be told from the time-out");
  end

  // The second token after reset, arriving in cycle t, ends the rejoin in its decision cycle t+1,
  // and the statistics see the state a cycle late, so REJOIN reads 1 in a read from cycle t+1 and
  // 0 in one from t+2
  for (int k = 0; k < 2; k++) begin
    bit [31:0] first = {FLIT_TOKEN, 4'($urandom()), 13'($urandom()), 13'($urandom())};
    bit [31:0] second = {FLIT_TOKEN, 4'($urandom()), 13'($urandom()), 13'($urandom())};
    longint at, x;
    reset_dut($urandom_range(1, 8));
    idle(16);
    inject_flit(first, at);
    idle(8);
    x = tb.cycle + 4;
    fork
      begin
        idle_until(x + k);
        read_at(REG_POOL_STATUS, data, a);
      end
      begin
        while (tb.cycle < x - 1) @(posedge tb.clk);
        inject_flit(second, at);
      end
    join
    $display("INFO %s seed=%0d: POOL_STATUS reads 0x%08h in the read from cycle %0d, the second token in cycle %0d",
             test, seed, data, a, at);
    check(at == x && a == at + 1 + k, $sformatf("the read from cycle %0d and the token in cycle %0d missed their cycles %0d and %0d",
                                                a, at, x + 1 + k, x));
    check(data[4] == (k == 0), $sformatf("POOL_STATUS reads 0x%08h in the read from cycle %0d, the second token arrived in cycle %0d",
                                         data, a, at));
    idle(8);
  end
endtask
