// TYPES
typedef enum int {ACC_RW, ACC_RO, ACC_W1S, ACC_W1C, ACC_WC} acc_e;

typedef enum int {
  OP_READ,
  OP_READ_MISALIGNED,
  OP_WRITE,
  OP_WRITE_PARTIAL,
  OP_WRITE_UNPRIV,
  OP_WRITE_MISALIGNED
} op_e;

typedef enum int {ERR_NONE, ERR_UNMAPPED, ERR_MISALIGNED, ERR_READ_ONLY, ERR_UNPRIV} err_e;

localparam int NUM_REGS = 266;  // mapped registers, active copies and statistics included
localparam int NUM_SHADOW = 82;  // shadow words from 0x100 to 0x244

typedef enum int {
  RULE_BUCKET_LOW, RULE_BUCKET_HIGH,
  RULE_TRRD_S_LOW, RULE_TRRD_L_LOW, RULE_TFAW_LOW,
  RULE_PERIOD_ZERO, RULE_PERIOD_ROUND, RULE_PERIOD_TOP,
  RULE_CHAN_ZERO, RULE_CHAN_CEIL,
  RULE_SUBCH_ZERO, RULE_SUBCH_CEIL, RULE_SUBCH_CHAN,
  RULE_RANK_ZERO, RULE_RANK_CEIL, RULE_RANK_SUBCH,
  RULE_SHARE_ZERO, RULE_SHARE_RANK,
  RULE_CAP_RATE_ZERO, RULE_CAP_RATE_HIGH, RULE_CAP_DEPTH_LOW,
  RULE_RAMP_ZERO,
  RULE_EMER_ACT_ZERO, RULE_EMER_ACT_CEIL, RULE_EMER_RATE_ZERO, RULE_EMER_RATE_HIGH,
  RULE_STARVE_LOW,
  RULE_TREFI_LOW, RULE_POSTPONE_ZERO, RULE_POSTPONE_HIGH, RULE_PULLIN_HIGH,
  RULE_PULLIN_TIMEOUT_ZERO,
  RULE_RAAIMT_ZERO, RULE_RAAMMT_LOW, RULE_REF_DEC_HIGH,
  RULE_THERM_UP_ORDER, RULE_SAFE_STEP_HIGH,
  RULE_THERM_ACT_ZERO, RULE_THERM_ACT_CEIL, RULE_THERM_RATE_ZERO, RULE_THERM_RATE_HIGH,
  RULE_PWR_LIMIT_ZERO, RULE_SETPOINT_ZERO,
  RULE_BUDGET_MAX_ZERO, RULE_BUDGET_MIN_HIGH, RULE_SAFE_BUDGET_LOW, RULE_SAFE_BUDGET_HIGH,
  RULE_PT_MIN_HIGH, RULE_PT_SLEW_ZERO, RULE_PT_TIMING_ZERO, RULE_PT_RUNS_ZERO,
  RULE_TT_MIN_HIGH, RULE_TT_SLEW_ZERO, RULE_TT_TIMING_ZERO, RULE_TT_RUNS_ZERO,
  RULE_PD_IDLE_ZERO,
  RULE_CREDIT_DEPTH_LOW, RULE_BUDGET_STEP_ZERO,
  RULE_POOL_STEP_ZERO, RULE_POOL_FLOOR_HIGH, RULE_POOL_BORROW_ZERO, RULE_POOL_ROUND_LOW,
  RULE_POOL_LEASE_LOW,
  RULE_TENANT_ZERO, RULE_TENANT_CEIL, RULE_TENANT_CHAN,
  RULE_RH_HOT_ZERO, RULE_RH_GAP_ZERO, RULE_RH_BURST_ZERO,
  RULE_SHARE_SUBCH, RULE_SHARE_CHAN, RULE_STARVE_CAP, RULE_RH_HOT_MMT,
  NUM_RULES
} rule_e;

typedef struct {
  string     name;
  acc_e      acc;
  bit [31:0] mask;     // defined bits
  bit [31:0] reset;
  bit [31:0] dynamic;  // bits set by the hardware, predicted only after reset
  int        index;
} reg_desc_t;

typedef struct {
  string     reg_name;
  string     name;
  bit [11:0] addr;
  int        lsb;
  int        width;
  bit [31:0] reset;
} field_t;

typedef struct {
  bit [31:0] value[NUM_SHADOW];  // active set, indexed by shadow word from 0x100
  bit [31:0] recip;
  bit [95:0] flags;
  int        count;      // clamped fields
  bit [NUM_RULES-1:0] rules;
} sanitized_t;

class tq_reg_model;

  // RANK SLOTS
  // The map gives rank r of subchannel s the index 4s + r at every size (RANK_ACT_LIMIT, their
  // clamp flags, WITHHELD and the log argument). A build with fewer ranks has no rank behind the
  // upper slots of each subchannel. Their registers and flags read zero and ignore writes.
  localparam int RANK_SLOTS = 4;  // per subchannel
  localparam int STATUS_IN_FORCE = 16;  // STATUS.CREDIT_IN_FORCE

  static function int rank_slot(int s, int r);
    return RANK_SLOTS * s + r;
  endfunction

  static function bit slot_has_rank(int slot);
    return slot % RANK_SLOTS < tq_pkg::NUM_RANKS;
  endfunction

  // TENANT SLOTS
  // Tenant u has the index u at every size. A build with fewer tenants keeps the map registers, but
  // the registers and bits of an absent tenant read zero and ignore writes, and a map field keeps
  // only the low log2(NUM_TENANTS) bits.
  localparam int TENANT_SLOTS = tq_pkg::MAX_TENANTS;
  localparam int TENANT_BITS = $clog2(tq_pkg::NUM_TENANTS);

  static function bit slot_has_tenant(int u);
    return u < tq_pkg::NUM_TENANTS;
  endfunction

  // REGISTER TABLE
  reg_desc_t desc[bit [11:0]];
  bit [11:0] order[$];
  bit [11:0] shadow_addrs[$];
  field_t    shadow_fields[$];

  // STATE
  bit [31:0] value[bit [11:0]];
  bit        dynamic_known;
  bit        stat_known[bit [11:0]];
  bit        pending;
  sanitized_t next_set;
  bit [NUM_RULES-1:0] rules_seen;

  // COVERAGE
  covergroup cg_access with function sample(int index, op_e op);
    reg_cp: coverpoint index {bins regs[] = {[0:NUM_REGS-1]};}
    op_cp: coverpoint op {bins ops[] = {[OP_READ:OP_WRITE_MISALIGNED]};}
    reg_x_op: cross reg_cp, op_cp;
  endgroup

  covergroup cg_type with function sample(acc_e acc, op_e op);
    acc_cp: coverpoint acc {bins types[] = {[ACC_RW:ACC_WC]};}
    op_cp: coverpoint op {bins ops[] = {[OP_READ:OP_WRITE_MISALIGNED]};}
    acc_x_op: cross acc_cp, op_cp;
  endgroup

  covergroup cg_rule with function sample(rule_e rule);
    rule_cp: coverpoint rule {bins rules[] = {[0:NUM_RULES-1]};}
  endgroup

  // Reads can only fail on the address
  covergroup cg_slverr with function sample(err_e cause, bit is_write);
    cause_cp: coverpoint {cause, is_write} {
      bins unmapped_read = {{ERR_UNMAPPED, 1'b0}};
      bins unmapped_write = {{ERR_UNMAPPED, 1'b1}};
      bins misaligned_read = {{ERR_MISALIGNED, 1'b0}};
      bins misaligned_write = {{ERR_MISALIGNED, 1'b1}};
      bins read_only_write = {{ERR_READ_ONLY, 1'b1}};
      bins unpriv_write = {{ERR_UNPRIV, 1'b1}};
    }
  endgroup

  function new();
    cg_access = new;
    cg_type = new;
    cg_rule = new;
    cg_slverr = new;
    build();
    reset();
  endfunction

  // MAP CONSTRUCTION
  local function void field(bit [11:0] addr, string reg_name, string name, int msb, int lsb,
                            acc_e acc, bit [31:0] rst, bit [31:0] dynamic = 0);
    bit [31:0] fmask = ((64'h1 << (msb - lsb + 1)) - 1) << lsb;
    if (!desc.exists(addr)) begin
      reg_desc_t d;
      d.name = reg_name;
      d.acc = acc;
      d.mask = 0;
      d.reset = 0;
      d.dynamic = 0;
      d.index = order.size();
      desc[addr] = d;
      order.push_back(addr);
    end
    desc[addr].mask |= fmask;
    desc[addr].reset |= (rst << lsb) & fmask;
    desc[addr].dynamic |= dynamic & fmask;
    if (addr >= 12'h100 && addr <= tq_pkg::SHADOW_LAST) begin
      field_t f;
      f.reg_name = reg_name;
      f.name = name;
      f.addr = addr;
      f.lsb = lsb;
      f.width = msb - lsb + 1;
      f.reset = rst;
      shadow_fields.push_back(f);
    end
  endfunction

  local function void shadow(bit [11:0] addr, string reg_name, string name, int msb, int lsb,
                             bit [31:0] rst);
    field(addr, reg_name, name, msb, lsb, ACC_RW, rst);
  endfunction

  local function void build();
    bit [31:0] all = '1;

    // Control and status
    field(12'h000, "ID", "ID", 31, 0, ACC_RO, 32'h5451_0100);
    field(12'h004, "CTRL", "COMMIT", 0, 0, ACC_W1S, 0);
    field(12'h008, "STATUS", "COMMIT_PENDING", 0, 0, ACC_RO, 0);
    field(12'h008, "STATUS", "EMERGENCY", 1, 1, ACC_RO, 0);
    field(12'h008, "STATUS", "PWR_SRC", 3, 2, ACC_RO, 2, all);
    field(12'h008, "STATUS", "TEMP_LOST", 5, 4, ACC_RO, 3, all);
    field(12'h008, "STATUS", "STEP0", 10, 8, ACC_RO, 0, all);
    field(12'h008, "STATUS", "STEP1", 14, 12, ACC_RO, 0, all);
    field(12'h008, "STATUS", "LOOP_SAFE", 15, 15, ACC_RO, 0, all);
    field(12'h008, "STATUS", "CREDIT_IN_FORCE", STATUS_IN_FORCE, STATUS_IN_FORCE, ACC_RO, 0, all);
    field(12'h00C, "CLAMP_FLAGS0", "FLAGS", 31, 0, ACC_W1C, 0);
    field(12'h010, "CLAMP_FLAGS1", "FLAGS", 31, 0, ACC_W1C, 0);
    field(12'h014, "CLAMP_COUNT", "COUNT", 31, 0, ACC_WC, 0);
    // Causes other than CLAMP and COMMIT_DONE come from units these tests keep idle
    field(12'h018, "INT_STATUS", "CAUSE", tq_pkg::NUM_INT - 1, 0, ACC_W1C, 0, 32'h3FFC);
    field(12'h01C, "INT_ENABLE", "ENABLE", tq_pkg::NUM_INT - 1, 0, ACC_RW, 0);
    field(12'h020, "EST_RECIP", "RECIP", 31, 0, ACC_RO, 262144);
    field(12'h024, "TENANT_INT_ENABLE", "ENABLE", tq_pkg::NUM_TENANTS - 1, 0, ACC_RW, 0);
    field(12'h028, "CLAMP_FLAGS2", "FLAGS", tq_pkg::NUM_CLAMP_FLAGS - 65, 0, ACC_W1C, 0);

    // Shadow set
    shadow(12'h100, "MODE", "MODE", tq_pkg::NUM_MODES - 1, 0, 0);
    shadow(12'h104, "WINDOW", "BUCKET_LEN", 8, 0, 64);
    shadow(12'h108, "EST_PERIOD", "PERIOD", 19, 0, 16384);
    shadow(12'h10C, "TIMING", "TFAW", 7, 0, 32);
    shadow(12'h10C, "TIMING", "TRRD_S", 15, 8, 8);
    shadow(12'h10C, "TIMING", "TRRD_L", 23, 16, 13);
    for (int i = 0; i < tq_pkg::NUM_SUBCH * RANK_SLOTS; i++)
      shadow(12'h110 + 4 * i, $sformatf("RANK_ACT_LIMIT%0d", i), "LIMIT", 15, 0, 1024);
    for (int i = 0; i < 2; i++)
      shadow(12'h130 + 4 * i, $sformatf("SUBCH_ACT_LIMIT%0d", i), "LIMIT", 15, 0, 2048);
    shadow(12'h138, "CHAN_ACT_LIMIT", "LIMIT", 15, 0, 4096);
    shadow(12'h13C, "MIN_SHARE", "SHARE", 15, 0, 8);
    for (int i = 0; i < 2; i++) begin
      shadow(12'h140 + 4 * i, $sformatf("RD_CAP%0d", i), "RATE", 9, 0, 512);
      shadow(12'h140 + 4 * i, $sformatf("RD_CAP%0d", i), "DEPTH", 25, 16, 64);
    end
    for (int i = 0; i < 2; i++) begin
      shadow(12'h148 + 4 * i, $sformatf("WR_CAP%0d", i), "RATE", 9, 0, 512);
      shadow(12'h148 + 4 * i, $sformatf("WR_CAP%0d", i), "DEPTH", 25, 16, 64);
    end
    shadow(12'h150, "RAMP", "ACT_STEP", 15, 0, 64);
    shadow(12'h150, "RAMP", "RATE_STEP", 25, 16, 32);
    shadow(12'h154, "EMER_CFG", "FILTER", 1, 0, 1);
    shadow(12'h158, "EMER_ACT_LIMIT", "LIMIT", 15, 0, 16);
    shadow(12'h15C, "EMER_COL_RATE", "RD_RATE", 9, 0, 64);
    shadow(12'h15C, "EMER_COL_RATE", "WR_RATE", 25, 16, 64);
    shadow(12'h160, "STARVE_BOUND", "BOUND", 15, 0, 1024);
    shadow(12'h164, "REF_CFG0", "TREFI", 15, 0, 1248);
    shadow(12'h164, "REF_CFG0", "POSTPONE", 19, 16, 4);
    shadow(12'h164, "REF_CFG0", "PULLIN", 23, 20, 4);
    shadow(12'h168, "REF_CFG1", "PULLIN_TIMEOUT", 15, 0, 256);
    shadow(12'h16C, "RAA_CFG0", "RAAIMT", 8, 0, 32);
    shadow(12'h16C, "RAA_CFG0", "RAAMMT", 24, 16, 96);
    shadow(12'h170, "RAA_CFG1", "REF_DEC", 8, 0, 32);
    shadow(12'h174, "TEMP_HIGH", "TEMP", 15, 0, 16'h0550);
    begin
      bit [15:0] up_reset[4] = '{16'h0500, 16'h0550, 16'h05A0, 16'h05F0};
      int act_reset[4] = '{512, 256, 128, 64};
      int rate_reset[4] = '{384, 256, 128, 64};
      for (int i = 0; i < 4; i++)
        shadow(12'h178 + 4 * i, $sformatf("THERM_UP%0d", i), "TEMP", 15, 0, up_reset[i]);
      shadow(12'h188, "THERM_CFG", "HYST", 15, 0, 16'h0020);
      shadow(12'h188, "THERM_CFG", "SAFE_STEP", 18, 16, 4);
      for (int i = 0; i < 4; i++)
        shadow(12'h18C + 4 * i, $sformatf("THERM_ACT_LIMIT%0d", i), "LIMIT", 15, 0, act_reset[i]);
      for (int i = 0; i < 4; i++) begin
        shadow(12'h19C + 4 * i, $sformatf("THERM_COL_RATE%0d", i), "RD_RATE", 9, 0, rate_reset[i]);
        shadow(12'h19C + 4 * i, $sformatf("THERM_COL_RATE%0d", i), "WR_RATE", 25, 16, rate_reset[i]);
      end
    end
    shadow(12'h1AC, "PWR_LIMIT", "LIMIT", 15, 0, 20000);
    shadow(12'h1B0, "PI_GAIN", "KP", 15, 0, 16'h0100);
    shadow(12'h1B0, "PI_GAIN", "KI", 31, 16, 16'h0800);
    shadow(12'h1B4, "PI_CFG", "SETPOINT_STEP", 15, 0, 500);
    shadow(12'h1B4, "PI_CFG", "SAFE_BUDGET", 31, 16, 4096);
    shadow(12'h1B8, "PI_LIMITS", "BUDGET_MIN", 15, 0, 256);
    shadow(12'h1B8, "PI_LIMITS", "BUDGET_MAX", 31, 16, 16'hFFFF);
    shadow(12'h1BC, "PT_STATUS_MASK", "MASK", 15, 0, 16'hFFFF);
    shadow(12'h1C0, "PT_RANGE", "MIN", 15, 0, 0);
    shadow(12'h1C0, "PT_RANGE", "MAX", 31, 16, 60000);
    shadow(12'h1C4, "PT_SLEW", "SLEW", 15, 0, 4000);
    shadow(12'h1C8, "PT_TIMING", "STALE", 15, 0, 2048);
    shadow(12'h1C8, "PT_TIMING", "STUCK", 23, 16, 16);
    shadow(12'h1CC, "PT_RUNS", "BAD_RUN", 7, 0, 4);
    shadow(12'h1CC, "PT_RUNS", "GOOD_RUN", 15, 8, 8);
    shadow(12'h1D0, "TT_STATUS_MASK", "MASK", 15, 0, 16'hFFFF);
    shadow(12'h1D4, "TT_RANGE", "MIN", 15, 0, 16'hFD80);
    shadow(12'h1D4, "TT_RANGE", "MAX", 31, 16, 16'h07D0);
    shadow(12'h1D8, "TT_SLEW", "SLEW", 15, 0, 16'h0050);
    shadow(12'h1DC, "TT_TIMING", "STALE", 15, 0, 32768);
    shadow(12'h1DC, "TT_TIMING", "STUCK", 23, 16, 255);
    shadow(12'h1E0, "TT_RUNS", "BAD_RUN", 7, 0, 4);
    shadow(12'h1E0, "TT_RUNS", "GOOD_RUN", 15, 8, 8);
    shadow(12'h1E4, "EW_CMD0", "ACT", 15, 0, 2000);
    shadow(12'h1E4, "EW_CMD0", "RD", 31, 16, 1200);
    shadow(12'h1E8, "EW_CMD1", "WR", 15, 0, 1400);
    shadow(12'h1EC, "EW_REF", "AB", 15, 0, 40000);
    shadow(12'h1EC, "EW_REF", "SB", 31, 16, 6000);
    shadow(12'h1F0, "EW_BG0", "ACTIVE", 15, 0, 600);
    shadow(12'h1F0, "EW_BG0", "PD", 31, 16, 250);
    shadow(12'h1F4, "EW_BG1", "SR", 15, 0, 60);
    shadow(12'h1F8, "PD_IDLE", "CYCLES", 15, 0, 512);
    shadow(12'h1FC, "CREDIT_CFG", "DEPTH", 19, 0, 16384);
    shadow(12'h1FC, "CREDIT_CFG", "BUDGET_STEP", 31, 20, 16);
    shadow(12'h200, "POOL_CTRL", "ENABLE", 0, 0, 0);
    shadow(12'h200, "POOL_CTRL", "MASTER", 1, 1, 0);
    shadow(12'h204, "POOL_STEP", "STEP", 12, 0, 250);
    shadow(12'h204, "POOL_STEP", "MARGIN", 31, 16, 500);
    shadow(12'h208, "POOL_BOUNDS", "FLOOR", 15, 0, 0);
    shadow(12'h208, "POOL_BOUNDS", "MAX_BORROW", 28, 16, 4000);
    shadow(12'h20C, "POOL_LEASE", "LEASE", 19, 0, 1024);
    shadow(12'h210, "POOL_ROUND", "ROUND", 15, 0, 128);
    for (int i = 0; i < 2; i++)
      for (int k = 0; k < 8; k++)
        if (TENANT_BITS > 0)
          shadow(12'h214 + 4 * i, $sformatf("TENANT_MAP%0d", i), $sformatf("CLASS%0d", 8 * i + k),
                 4 * k + TENANT_BITS - 1, 4 * k, 0);
    for (int u = 0; u < TENANT_SLOTS; u++)
      shadow(12'h21C + 4 * u, $sformatf("TENANT_ACT_LIMIT%0d", u), "LIMIT", 15, 0, 4096);
    shadow(12'h23C, "RH_HOT", "HOT", 8, 0, 64);
    shadow(12'h240, "RH_GAP", "GAP", 15, 0, 64);
    shadow(12'h244, "RH_BURST", "BURST", 7, 0, 4);

    // Active copies, read-only
    foreach (order[i]) begin
      bit [11:0] addr = order[i];
      if (addr >= 12'h100 && addr <= tq_pkg::SHADOW_LAST) shadow_addrs.push_back(addr);
    end
    foreach (shadow_addrs[i]) begin
      reg_desc_t d = desc[shadow_addrs[i]];
      d.name = {d.name, "_ACTIVE"};
      d.acc = ACC_RO;
      d.index = order.size();
      desc[shadow_addrs[i] + 12'h400] = d;
      order.push_back(shadow_addrs[i] + 12'h400);
    end

    // Statistics block
    field(12'h800, "THROTTLED_CYCLES", "COUNT", 31, 0, ACC_RW, 0, all);
    field(12'h804, "FORCED_PASSES", "COUNT", 31, 0, ACC_RW, 0, all);
    field(12'h808, "UNRECOGNIZED", "COUNT", 31, 0, ACC_RW, 0, all);
    field(12'h80C, "FALLBACK_EVENTS", "COUNT", 31, 0, ACC_RW, 0, all);
    field(12'h810, "EMERGENCY_EVENTS", "COUNT", 31, 0, ACC_RW, 0, all);
    for (int i = 0; i < tq_pkg::NUM_KINDS * tq_pkg::NUM_SUBCH * RANK_SLOTS; i++)
      field(12'h820 + 4 * i, $sformatf("WITHHELD%0d", i), "COUNT", 31, 0, ACC_RW, 0, all);
    for (int i = 0; i < 5; i++)
      field(12'h880 + 4 * i, $sformatf("PT_REJECT%0d", i), "COUNT", 31, 0, ACC_RW, 0, all);
    for (int i = 0; i < 5; i++)
      field(12'h8A0 + 4 * i, $sformatf("TT_REJECT%0d", i), "COUNT", 31, 0, ACC_RW, 0, all);
    field(12'h8C0, "EST_POWER", "MW", 15, 0, ACC_RO, 0, all);
    field(12'h8C4, "TELEM_POWER", "MW", 15, 0, ACC_RO, 0, all);
    field(12'h8C8, "LOOP_BUDGET", "BUDGET", 15, 0, ACC_RO, 16'hFFFF, all);
    field(12'h8CC, "TEMP_FILT", "DIMM0", 15, 0, ACC_RO, 0, all);
    field(12'h8CC, "TEMP_FILT", "DIMM1", 31, 16, ACC_RO, 0, all);
    field(12'h8D0, "CREDIT_LEVEL", "LEVEL", 31, 0, ACC_RO, 0, all);
    // With a standalone ring the pool rejoins for POOL_LEASE + 2 x POOL_ROUND cycles after reset
    field(12'h8D4, "POOL_LOAN", "BORROWED", 12, 0, ACC_RO, 0, all);
    field(12'h8D4, "POOL_LOAN", "LENT", 31, 16, ACC_RO, 0, all);
    field(12'h8D8, "POOL_LIMIT", "LIMIT", 17, 0, ACC_RO, 0, all);
    field(12'h8DC, "POOL_STATUS", "EPOCH", 3, 0, ACC_RO, 0, all);
    field(12'h8DC, "POOL_STATUS", "REJOIN", 4, 4, ACC_RO, 1, all);
    field(12'h8DC, "POOL_STATUS", "DRAIN", 5, 5, ACC_RO, 0, all);
    field(12'h8DC, "POOL_STATUS", "CLAIM", 28, 16, ACC_RO, 0, all);
    begin
      string pool_counters[8] = '{"POOL_TOKENS", "POOL_LENDS", "POOL_BORROWS", "POOL_RECALLS",
                                  "POOL_EXPIRIES", "POOL_REGENS", "POOL_DROPPED", "POOL_UNKNOWN"};
      foreach (pool_counters[i])
        field(12'h8E0 + 4 * i, pool_counters[i], "COUNT", 31, 0, ACC_RW, 0, all);
    end
    for (int u = 0; u < TENANT_SLOTS; u++)
      field(12'h900 + 4 * u, $sformatf("TENANT_WITHHELD%0d", u), "COUNT", 31, 0, ACC_RW, 0, all);
    for (int u = 0; u < TENANT_SLOTS; u++)
      field(12'h920 + 4 * u, $sformatf("TENANT_SUM%0d", u), "SUM", 14, 0, ACC_RO, 0, all);
    field(12'h940, "TENANT_AT_LIMIT", "FLAGS", tq_pkg::NUM_TENANTS - 1, 0, ACC_W1C, 0, all);
    for (int i = 0; i < tq_pkg::NUM_SUBCH * RANK_SLOTS; i++)
      field(12'h960 + 4 * i, $sformatf("RH_WITHHELD%0d", i), "COUNT", 31, 0, ACC_RW, 0, all);
    field(12'h980, "RH_DROPPED", "COUNT", 31, 0, ACC_RW, 0, all);
    for (int s = 0; s < tq_pkg::NUM_SUBCH; s++)
      field(12'h984 + 4 * s, $sformatf("RAA_LEFT_OUT%0d", s), "COUNT", 31, 0, ACC_RW, 0, all);
    // The hot-bank counts follow the refresh guard's mask, which the tests set from the hint port
    for (int s = 0; s < tq_pkg::NUM_SUBCH; s++)
      field(12'h98C + 4 * s, $sformatf("RH_HOT_BANKS%0d", s), "RANKS", 29, 0, ACC_RO, 0, all);
    field(12'h994, "RH_STATUS", "MMT_REACHED", 0, 0, ACC_W1C, 0, all);
    field(12'h998, "RH_FORCE", "GAP", 15, 0, ACC_RO, 64, all);
    field(12'h998, "RH_FORCE", "HOT", 24, 16, ACC_RO, 64, all);
    field(12'h998, "RH_FORCE", "MODE", 31, 31, ACC_RO, 0, all);
    field(12'hC00, "LOG_STATUS", "COUNT", 6, 0, ACC_WC, 0, all);
    field(12'hC00, "LOG_STATUS", "OVERFLOW", 8, 8, ACC_WC, 0, all);
    field(12'hC04, "LOG_INDEX", "INDEX", 5, 0, ACC_RW, 0);
    field(12'hC08, "LOG_DATA_LO", "DATA", 31, 0, ACC_RO, 0, all);
    field(12'hC0C, "LOG_DATA_HI", "DATA", 31, 0, ACC_RO, 0, all);
    if (order.size() != NUM_REGS) $fatal(1, "register table holds %0d registers", order.size());
  endfunction

  // QUERIES
  function bit mapped(bit [11:0] addr);
    return addr[1:0] == 0 && desc.exists(addr);
  endfunction

  function bit is_stats(bit [11:0] addr);
    return addr >= 12'h800 && addr <= 12'hCFC;
  endfunction

  function bit is_shadow(bit [11:0] addr);
    return mapped(addr) && addr >= 12'h100 && addr <= tq_pkg::SHADOW_LAST;
  endfunction

  function bit [31:0] reset_value(bit [11:0] addr);
    return mapped(addr) && !absent(addr) && !absent_tenant(addr) ? desc[addr].reset : 0;
  endfunction

  function string name(bit [11:0] addr);
    if (addr[1:0] != 0) return "misaligned";
    return desc.exists(addr) ? desc[addr].name : "unmapped";
  endfunction

  function bit [31:0] shadow_field(bit [11:0] addr, string fname);
    foreach (shadow_fields[i])
      if (shadow_fields[i].addr == addr && shadow_fields[i].name == fname)
        return (value[addr] >> shadow_fields[i].lsb) & ((64'h1 << shadow_fields[i].width) - 1);
    $fatal(1, "no field %s at 0x%03h", fname, addr);
    return 0;
  endfunction

  function int active_bucket_len();
    return value[12'h504][8:0];
  endfunction

  function bit [95:0] flags();
    return {value[12'h028], value[12'h010], value[12'h00C]};
  endfunction

  // RESET
  function void reset();
    value.delete();
    foreach (desc[addr]) value[addr] = reset_value(addr);
    foreach (desc[addr]) stat_known[addr] = is_stats(addr);
    dynamic_known = 1;
    pending = 0;
    // Within a few cycles of reset both DIMMs read lost, so both steps go to the active SAFE_STEP,
    // and every rank turns urgent, which raises REF_URGENT and THERM_STEP.
    value[12'h008][10:8] = value[12'h588][18:16];
    value[12'h008][14:12] = value[12'h588][18:16];
    value[12'h018][5] = value[12'h588][18:16] != 0;
    value[12'h018][6] = 1'b1;
  endfunction

  // Bits that the units set in the first cycles after reset
  static function bit [31:0] settling(bit [11:0] addr);
    case (addr)
      12'h008: return 32'h0000_7700;
      12'h018: return 32'h0000_0060;
      default: return 32'h0;
    endcase
  endfunction

  // Hardware-set bits are checked only until this is called
  function void forget_dynamic();
    dynamic_known = 0;
    foreach (desc[addr]) if (is_stats(addr) && desc[addr].dynamic != 0) stat_known[addr] = 0;
  endfunction

  function void set_stat(bit [11:0] addr, bit [31:0] count);
    value[addr] = count;
    stat_known[addr] = 1;
  endfunction

  // APB ACCESS
  static function bit [31:0] strobe_mask(bit [3:0] strb);
    bit [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b +: 8] = {8{strb[b]}};
    return m;
  endfunction

  function err_e write_cause(bit [11:0] addr, bit [2:0] prot);
    if (addr[1:0] != 0) return ERR_MISALIGNED;
    if (!desc.exists(addr)) return ERR_UNMAPPED;
    if (!prot[0]) return ERR_UNPRIV;
    if (desc[addr].acc == ACC_RO) return ERR_READ_ONLY;
    return ERR_NONE;
  endfunction

  // Returns the expected PSLVERR and applies the write
  function bit write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                     bit [2:0] prot = 3'b001);
    err_e cause = write_cause(addr, prot);
    bit [31:0] bytes = strobe_mask(strb);
    op_e op = addr[1:0] != 0 ? OP_WRITE_MISALIGNED : !prot[0] ? OP_WRITE_UNPRIV :
              strb != 4'hF ? OP_WRITE_PARTIAL : OP_WRITE;

    if (desc.exists(addr & 12'hFFC)) begin
      cg_access.sample(desc[addr & 12'hFFC].index, op);
      cg_type.sample(desc[addr & 12'hFFC].acc, op);
    end
    if (cause != ERR_NONE) begin
      cg_slverr.sample(cause, 1);
      return 1;
    end
    if (absent(addr) || absent_tenant(addr)) return 0;

    case (desc[addr].acc)
      ACC_RW: value[addr] = ((value[addr] & ~bytes) | (data & bytes)) & desc[addr].mask;
      ACC_W1S: if ((data & bytes & desc[addr].mask) != 0 && !pending) request();
      ACC_W1C: value[addr] &= ~(data & bytes & desc[addr].mask);
      // Any write clears, but only in the bytes that the strobes enable
      ACC_WC: value[addr] &= ~bytes;
      default: ;
    endcase
    // A write to LOG_STATUS with any strobe empties the whole log
    if (addr == 12'hC00 && strb != 0) value[12'hC00] = 0;
    return 0;
  endfunction

  // Returns the expected PSLVERR, the data and the bits to compare
  function bit read(bit [11:0] addr, output bit [31:0] data, output bit [31:0] check);
    data = 0;
    check = '1;
    if (desc.exists(addr & 12'hFFC)) begin
      op_e op = addr[1:0] != 0 ? OP_READ_MISALIGNED : OP_READ;
      cg_access.sample(desc[addr & 12'hFFC].index, op);
      cg_type.sample(desc[addr & 12'hFFC].acc, op);
    end
    if (addr[1:0] != 0) begin
      cg_slverr.sample(ERR_MISALIGNED, 0);
      check = 0;
      return 1;
    end
    if (!desc.exists(addr)) begin
      cg_slverr.sample(ERR_UNMAPPED, 0);
      return 1;
    end
    data = value[addr];
    if (addr == 12'h004) data = pending;
    if (addr == 12'h008) data[0] = pending;
    if (is_stats(addr)) begin
      if (!stat_known[addr]) check = ~desc[addr].mask;
    end else if (!dynamic_known) begin
      check = ~desc[addr].dynamic;
    end
    if (absent(addr) || absent_tenant(addr)) check = '1;
    return 0;
  endfunction

  // A TENANT_ACT_LIMIT (shadow or active), TENANT_WITHHELD or TENANT_SUM register of a tenant
  // this build does not have
  static function bit absent_tenant(bit [11:0] addr);
    bit [11:0] shadow_addr = addr >= 12'h600 && addr < 12'h640 ? addr - 12'h400 : addr;
    if (shadow_addr >= 12'h21C && shadow_addr < 12'h23C) return !slot_has_tenant((shadow_addr - 12'h21C) >> 2);
    if (addr >= 12'h900 && addr < 12'h940) return !slot_has_tenant(((addr - 12'h900) >> 2) % 8);
    return 0;
  endfunction

  static function int num_absent_tenants();
    return TENANT_SLOTS - tq_pkg::NUM_TENANTS;
  endfunction

  // A RANK_ACT_LIMIT (shadow or active) or WITHHELD register of a slot with no rank in this build
  static function bit absent(bit [11:0] addr);
    bit [11:0] shadow_addr = addr >= 12'h500 && addr < 12'h600 ? addr - 12'h400 : addr;
    if (shadow_addr >= 12'h110 && shadow_addr < 12'h130)
      return !slot_has_rank((shadow_addr - 12'h110) >> 2);
    if (addr >= 12'h820 && addr < 12'h880) return !slot_has_rank(((addr - 12'h820) >> 2) % 8);
    if (addr >= 12'h960 && addr < 12'h980) return !slot_has_rank((addr - 12'h960) >> 2);
    return 0;
  endfunction

  // Clamp flags of the slots with no rank
  static function bit [63:0] absent_flags();
    bit [63:0] m = 0;
    for (int i = 0; i < tq_pkg::NUM_SUBCH * RANK_SLOTS; i++)
      if (!slot_has_rank(i)) m[tq_pkg::CLF_RANK_LIMIT0 + i] = 1'b1;
    for (int u = 0; u < TENANT_SLOTS; u++)
      if (!slot_has_tenant(u)) m[tq_pkg::CLF_TENANT_LIMIT0 + u] = 1'b1;
    return m;
  endfunction

  static function int num_absent();
    return tq_pkg::NUM_SUBCH * (RANK_SLOTS - tq_pkg::NUM_RANKS);
  endfunction

  // COMMIT
  function void snapshot(output bit [31:0] set[NUM_SHADOW]);
    for (int i = 0; i < NUM_SHADOW; i++) set[i] = 0;
    foreach (shadow_addrs[i]) set[ix(shadow_addrs[i])] = value[shadow_addrs[i]];
  endfunction

  function void request();
    sanitized_t s;
    bit [31:0] set[NUM_SHADOW];
    snapshot(set);
    sanitize(set, s);
    next_set = s;
    pending = 1;
    for (int r = 0; r < NUM_RULES; r++)
      if (s.rules[r]) begin
        cg_rule.sample(rule_e'(r));
        rules_seen[r] = 1;
      end
  endfunction

  // The commit reached the active registers
  function void complete();
    if (!pending) return;
    foreach (shadow_addrs[i]) value[shadow_addrs[i] + 12'h400] = next_set.value[ix(shadow_addrs[i])];
    value[12'h020] = next_set.recip;
    value[12'h00C] |= next_set.flags[31:0];
    value[12'h010] |= next_set.flags[63:32];
    value[12'h028] |= next_set.flags[95:64] & desc[12'h028].mask;
    value[12'h014] += next_set.count;
    value[12'h018][1] = 1;
    if (next_set.count != 0) value[12'h018][0] = 1;
    pending = 0;
  endfunction

  function bit irq(bit [31:0] enable);
    return (value[12'h018] & enable) != 0;
  endfunction

  // SANITIZER
  sanitized_t work;

  // Physical activate ceiling of one rank per window
  static function int ceiling(int bucket_len, int tfaw);
    int w = 16 * bucket_len;
    int faw_bound = 4 * ((8 * w + tfaw - 1) / tfaw);
    return faw_bound < w ? faw_bound : w;
  endfunction

  static function int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  static function int ix(bit [11:0] addr);
    return (addr - 12'h100) >> 2;
  endfunction

  local function int get(bit [11:0] addr, int lsb, int width);
    return (work.value[ix(addr)] >> lsb) & ((64'h1 << width) - 1);
  endfunction

  local function void put(bit [11:0] addr, int lsb, int width, int f);
    bit [31:0] m = ((64'h1 << width) - 1) << lsb;
    work.value[ix(addr)] = (work.value[ix(addr)] & ~m) | ((f << lsb) & m);
  endfunction

  local function int floor_one(int v, rule_e rule);
    if (v != 0) return v;
    work.rules[rule] = 1;
    return 1;
  endfunction

  local function int cap(int v, int top, rule_e rule);
    if (v <= top) return v;
    work.rules[rule] = 1;
    return top;
  endfunction

  local function int at_least(int v, int bottom, rule_e rule);
    if (v >= bottom) return v;
    work.rules[rule] = 1;
    return bottom;
  endfunction

  // A share above the fit becomes the fit, and never less than 1
  local function int share_fit(int v, int fit, rule_e rule);
    int top = fit < 1 ? 1 : fit;
    if (v <= fit) return v;
    if (v != top) work.rules[rule] = 1;
    return top;
  endfunction

  // Store one field, and flag and count it when the value changed
  local function void store(bit [11:0] addr, int lsb, int width, int flag, int raw, int result);
    put(addr, lsb, width, result);
    if (raw == result) return;
    work.flags[flag] = 1;
    work.count++;
  endfunction

  local function void one_field(bit [11:0] addr, int lsb, int width, int flag, rule_e rule);
    int raw = get(addr, lsb, width);
    store(addr, lsb, width, flag, raw, floor_one(raw, rule));
  endfunction

  local function void rate_field(bit [11:0] addr, int lsb, int flag, rule_e zero_rule,
                                 rule_e high_rule);
    int raw = get(addr, lsb, 10);
    store(addr, lsb, 10, flag, raw, cap(floor_one(raw, zero_rule), 512, high_rule));
  endfunction

  local function void limit_field(bit [11:0] addr, int flag, int c, rule_e zero_rule,
                                  rule_e ceil_rule);
    int raw = get(addr, 0, 16);
    store(addr, 0, 16, flag, raw, cap(floor_one(raw, zero_rule), c, ceil_rule));
  endfunction

  function void sanitize(input bit [31:0] shadow[NUM_SHADOW], output sanitized_t s);
    int bucket_len, w, trrd_s, trrd_l, tfaw, c, period, raw, r;
    int chan, subch[2], rank, smallest;
    int raaimt, raammt, budget_min, budget_max, rate_min, starve_floor, heaviest;
    bit [15:0] prev_up, up, fixed, tmin, tmax;

    work.value = shadow;
    work.recip = 0;
    work.flags = 0;
    work.count = 0;
    work.rules = 0;

    // Bucket length and window
    raw = get(12'h104, 0, 9);
    bucket_len = cap(at_least(raw, 4, RULE_BUCKET_LOW), 256, RULE_BUCKET_HIGH);
    store(12'h104, 0, 9, 0, raw, bucket_len);
    w = 16 * bucket_len;

    // Activate timing
    raw = get(12'h10C, 8, 8);
    trrd_s = at_least(raw, 8, RULE_TRRD_S_LOW);
    store(12'h10C, 8, 8, 2, raw, trrd_s);
    raw = get(12'h10C, 16, 8);
    trrd_l = at_least(raw, trrd_s, RULE_TRRD_L_LOW);
    store(12'h10C, 16, 8, 3, raw, trrd_l);
    raw = get(12'h10C, 0, 8);
    tfaw = at_least(raw, trrd_l, RULE_TFAW_LOW);
    store(12'h10C, 0, 8, 4, raw, tfaw);
    c = ceiling(bucket_len, tfaw);

    // Estimation period
    raw = get(12'h108, 0, 20);
    period = raw;
    if (raw == 0) begin
      work.rules[RULE_PERIOD_ZERO] = 1;
      period = w;
    end else if (raw % w != 0) begin
      period = (raw + w - 1) / w * w;
      if (period > 20'hFFFFF) begin
        work.rules[RULE_PERIOD_TOP] = 1;
        period = 20'hFFFFF / w * w;
      end else begin
        work.rules[RULE_PERIOD_ROUND] = 1;
      end
    end
    store(12'h108, 0, 20, 1, raw, period);

    // Activate budgets: channel, subchannels, ranks, minimum share
    raw = get(12'h138, 0, 16);
    chan = cap(floor_one(raw, RULE_CHAN_ZERO), 4 * c, RULE_CHAN_CEIL);
    store(12'h138, 0, 16, 15, raw, chan);
    for (int i = 0; i < 2; i++) begin
      raw = get(12'h130 + 4 * i, 0, 16);
      r = cap(floor_one(raw, RULE_SUBCH_ZERO), 2 * c, RULE_SUBCH_CEIL);
      subch[i] = cap(r, chan, RULE_SUBCH_CHAN);
      store(12'h130 + 4 * i, 0, 16, 13 + i, raw, subch[i]);
    end
    smallest = 32'h7FFF_FFFF;
    for (int i = 0; i < tq_pkg::NUM_SUBCH * RANK_SLOTS; i++) begin
      if (!slot_has_rank(i)) continue;
      raw = get(12'h110 + 4 * i, 0, 16);
      r = cap(floor_one(raw, RULE_RANK_ZERO), c, RULE_RANK_CEIL);
      rank = cap(r, subch[i / RANK_SLOTS], RULE_RANK_SUBCH);
      store(12'h110 + 4 * i, 0, 16, tq_pkg::CLF_RANK_LIMIT0 + i, raw, rank);
      smallest = min2(smallest, rank);
    end
    // Tenant limits, against the sanitized channel limit while the static budget is on
    for (int u = 0; u < TENANT_SLOTS; u++) begin
      if (!slot_has_tenant(u)) continue;
      raw = get(12'h21C + 4 * u, 0, 16);
      r = cap(floor_one(raw, RULE_TENANT_ZERO), 4 * c, RULE_TENANT_CEIL);
      if (get(12'h100, tq_pkg::MODE_BUDGET, 1)) r = cap(r, chan, RULE_TENANT_CHAN);
      store(12'h21C + 4 * u, 0, 16, tq_pkg::CLF_TENANT_LIMIT0 + u, raw, r);
    end

    raw = get(12'h13C, 0, 16);
    r = cap(floor_one(raw, RULE_SHARE_ZERO), smallest, RULE_SHARE_RANK);
    store(12'h13C, 0, 16, 16, raw, r);

    // MIN_SHARE against the subchannel and channel limits, each with its own flag and count. The
    // specification derives the divisors 4 and 8 from the ranks of a subchannel and of the channel.
    raw = r;
    r = share_fit(r, min2(subch[0], subch[1]) / tq_pkg::NUM_RANKS, RULE_SHARE_SUBCH);
    store(12'h13C, 0, 16, 45, raw, r);
    raw = r;
    r = share_fit(r, chan / tq_pkg::NUM_RANKS_TOTAL, RULE_SHARE_CHAN);
    store(12'h13C, 0, 16, 46, raw, r);

    // Credits
    for (int i = 0; i < 2; i++) begin
      rate_field(12'h140 + 4 * i, 0, 17 + i, RULE_CAP_RATE_ZERO, RULE_CAP_RATE_HIGH);
      rate_field(12'h148 + 4 * i, 0, 19 + i, RULE_CAP_RATE_ZERO, RULE_CAP_RATE_HIGH);
    end
    for (int i = 0; i < 4; i++) begin
      raw = get(12'h140 + 4 * i, 16, 10);
      store(12'h140 + 4 * i, 16, 10, 21, raw, at_least(raw, 2, RULE_CAP_DEPTH_LOW));
    end
    one_field(12'h150, 0, 16, 22, RULE_RAMP_ZERO);
    one_field(12'h150, 16, 10, 22, RULE_RAMP_ZERO);

    // Emergency
    limit_field(12'h158, 23, c, RULE_EMER_ACT_ZERO, RULE_EMER_ACT_CEIL);
    rate_field(12'h15C, 0, 24, RULE_EMER_RATE_ZERO, RULE_EMER_RATE_HIGH);
    rate_field(12'h15C, 16, 24, RULE_EMER_RATE_ZERO, RULE_EMER_RATE_HIGH);

    // Starvation, against the slowest programmed read or write cap, then refresh and RAA. One
    // command of each rank of a subchannel at 256 / Rmin cycles apiece gives 1024 / Rmin at four
    // ranks.
    raw = get(12'h160, 0, 16);
    r = at_least(raw, 16, RULE_STARVE_LOW);
    store(12'h160, 0, 16, 25, raw, r);
    raw = r;
    rate_min = 512;
    for (int i = 0; i < 4; i++) rate_min = min2(rate_min, get(12'h140 + 4 * i, 0, 10));
    starve_floor = (256 * tq_pkg::NUM_RANKS + rate_min - 1) / rate_min;
    store(12'h160, 0, 16, 47, raw, at_least(r, starve_floor, RULE_STARVE_CAP));
    raw = get(12'h164, 0, 16);
    store(12'h164, 0, 16, 26, raw, at_least(raw, 64, RULE_TREFI_LOW));
    raw = get(12'h164, 16, 4);
    store(12'h164, 16, 4, 27, raw, cap(floor_one(raw, RULE_POSTPONE_ZERO), 8, RULE_POSTPONE_HIGH));
    raw = get(12'h164, 20, 4);
    store(12'h164, 20, 4, 28, raw, cap(raw, 8, RULE_PULLIN_HIGH));
    one_field(12'h168, 0, 16, 29, RULE_PULLIN_TIMEOUT_ZERO);
    raw = get(12'h16C, 0, 9);
    raaimt = floor_one(raw, RULE_RAAIMT_ZERO);
    store(12'h16C, 0, 9, 30, raw, raaimt);
    raw = get(12'h16C, 16, 9);
    raammt = at_least(raw, raaimt, RULE_RAAMMT_LOW);
    store(12'h16C, 16, 9, 31, raw, raammt);
    raw = get(12'h170, 0, 9);
    store(12'h170, 0, 9, 32, raw, cap(raw, raammt, RULE_REF_DEC_HIGH));

    // Steering; RH_HOT against the sanitized RAAMMT, with its own flag and count
    raw = get(12'h23C, 0, 9);
    r = floor_one(raw, RULE_RH_HOT_ZERO);
    store(12'h23C, 0, 9, tq_pkg::CLF_RH_HOT, raw, r);
    raw = r;
    if (r >= raammt) begin
      work.rules[RULE_RH_HOT_MMT] = 1;
      r = raammt > 1 ? raammt - 1 : 1;
    end
    store(12'h23C, 0, 9, tq_pkg::CLF_RH_HOT_MMT, raw, r);
    one_field(12'h240, 0, 16, tq_pkg::CLF_RH_GAP, RULE_RH_GAP_ZERO);
    one_field(12'h244, 0, 8, tq_pkg::CLF_RH_BURST, RULE_RH_BURST_ZERO);

    // Thermal, with thresholds compared as signed temperatures
    prev_up = get(12'h178, 0, 16);
    for (int i = 1; i < 4; i++) begin
      up = get(12'h178 + 4 * i, 0, 16);
      fixed = up;
      if ($signed(up) <= $signed(prev_up)) begin
        work.rules[RULE_THERM_UP_ORDER] = 1;
        fixed = prev_up + 16'd1;
      end
      store(12'h178 + 4 * i, 0, 16, 33, up, fixed);
      prev_up = fixed;
    end
    raw = get(12'h188, 16, 3);
    store(12'h188, 16, 3, 36, raw, cap(raw, 4, RULE_SAFE_STEP_HIGH));
    for (int i = 0; i < 4; i++)
      limit_field(12'h18C + 4 * i, 34, c, RULE_THERM_ACT_ZERO, RULE_THERM_ACT_CEIL);
    for (int i = 0; i < 4; i++) begin
      rate_field(12'h19C + 4 * i, 0, 35, RULE_THERM_RATE_ZERO, RULE_THERM_RATE_HIGH);
      rate_field(12'h19C + 4 * i, 16, 35, RULE_THERM_RATE_ZERO, RULE_THERM_RATE_HIGH);
    end

    // Power loop; SAFE_BUDGET is clamped into the sanitized limits
    one_field(12'h1AC, 0, 16, 37, RULE_PWR_LIMIT_ZERO);
    one_field(12'h1B4, 0, 16, 38, RULE_SETPOINT_ZERO);
    raw = get(12'h1B8, 16, 16);
    budget_max = floor_one(raw, RULE_BUDGET_MAX_ZERO);
    store(12'h1B8, 16, 16, tq_pkg::CLF_BUDGET, raw, budget_max);
    raw = get(12'h1B8, 0, 16);
    budget_min = cap(raw, budget_max, RULE_BUDGET_MIN_HIGH);
    store(12'h1B8, 0, 16, tq_pkg::CLF_BUDGET, raw, budget_min);
    raw = get(12'h1B4, 16, 16);
    r = cap(at_least(raw, budget_min, RULE_SAFE_BUDGET_LOW), budget_max, RULE_SAFE_BUDGET_HIGH);
    store(12'h1B4, 16, 16, tq_pkg::CLF_BUDGET, raw, r);

    // Energy credit; the depth holds one cycle of the heaviest throttled passes
    heaviest = get(12'h1E4, 0, 16);
    if (get(12'h1E4, 16, 16) > heaviest) heaviest = get(12'h1E4, 16, 16);
    if (get(12'h1E8, 0, 16) > heaviest) heaviest = get(12'h1E8, 0, 16);
    raw = get(12'h1FC, 0, 20);
    store(12'h1FC, 0, 20, tq_pkg::CLF_CREDIT_DEPTH, raw,
          at_least(raw, 4 * heaviest, RULE_CREDIT_DEPTH_LOW));
    one_field(12'h1FC, 20, 12, tq_pkg::CLF_BUDGET_STEP, RULE_BUDGET_STEP_ZERO);

    // Budget pooling; FLOOR against the sanitized PWR_LIMIT, LEASE against the sanitized ROUND
    one_field(12'h204, 0, 13, tq_pkg::CLF_POOL_STEP, RULE_POOL_STEP_ZERO);
    raw = get(12'h208, 0, 16);
    store(12'h208, 0, 16, tq_pkg::CLF_POOL_FLOOR, raw,
          cap(raw, get(12'h1AC, 0, 16), RULE_POOL_FLOOR_HIGH));
    one_field(12'h208, 16, 13, tq_pkg::CLF_POOL_MAX_BORROW, RULE_POOL_BORROW_ZERO);
    raw = get(12'h210, 0, 16);
    r = at_least(raw, 8, RULE_POOL_ROUND_LOW);
    store(12'h210, 0, 16, tq_pkg::CLF_POOL_ROUND, raw, r);
    raw = get(12'h20C, 0, 20);
    store(12'h20C, 0, 20, tq_pkg::CLF_POOL_LEASE, raw, at_least(raw, r, RULE_POOL_LEASE_LOW));

    // Power telemetry
    raw = get(12'h1C0, 0, 16);
    store(12'h1C0, 0, 16, 40, raw, cap(raw, get(12'h1C0, 16, 16), RULE_PT_MIN_HIGH));
    one_field(12'h1C4, 0, 16, 40, RULE_PT_SLEW_ZERO);
    one_field(12'h1C8, 0, 16, 41, RULE_PT_TIMING_ZERO);
    one_field(12'h1C8, 16, 8, 41, RULE_PT_TIMING_ZERO);
    one_field(12'h1CC, 0, 8, 41, RULE_PT_RUNS_ZERO);
    one_field(12'h1CC, 8, 8, 41, RULE_PT_RUNS_ZERO);

    // Temperature telemetry, signed range
    tmin = get(12'h1D4, 0, 16);
    tmax = get(12'h1D4, 16, 16);
    fixed = tmin;
    if ($signed(tmin) > $signed(tmax)) begin
      work.rules[RULE_TT_MIN_HIGH] = 1;
      fixed = tmax;
    end
    store(12'h1D4, 0, 16, 42, tmin, fixed);
    one_field(12'h1D8, 0, 16, 42, RULE_TT_SLEW_ZERO);
    one_field(12'h1DC, 0, 16, 43, RULE_TT_TIMING_ZERO);
    one_field(12'h1DC, 16, 8, 43, RULE_TT_TIMING_ZERO);
    one_field(12'h1E0, 0, 8, 43, RULE_TT_RUNS_ZERO);
    one_field(12'h1E0, 8, 8, 43, RULE_TT_RUNS_ZERO);

    one_field(12'h1F8, 0, 16, 44, RULE_PD_IDLE_ZERO);

    work.recip = 33'h1_0000_0000 / period;
    s = work;
  endfunction

endclass
