// Register reference for the tq_csr testbench, written from the register section of the specification.
package tb_csr_ref_pkg;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1S,
    ACC_W1C,
    ACC_WC
  } access_e;

  localparam int ACTIVE_OFFSET = 'h400;
  localparam int RECIP_OFFSET = 'h020;
  localparam int STATS_FIRST = 'h800;
  localparam int STATS_LAST = 'hCFC;
  localparam int NUM_FLAGS = 67;
  localparam int NUM_CAUSES = 14;
  localparam int TENANT_INT_ENABLE_OFFSET = 'h024;
  localparam longint unsigned PERIOD_MAX = 'hFFFFF;

  // Ranks per subchannel of the build. The map has four slots per subchannel whatever the build,
  // and the registers of a slot without a rank read 0 and ignore writes.
  localparam int RANKS = tq_pkg::NUM_RANKS;
  localparam int RANK_SLOTS = 4;
  localparam int RANK_LIMIT_FIRST = 'h110;
  localparam int RANK_LIMIT_LAST = 'h12C;

  function automatic bit slot_present(int slot);
    return slot % RANK_SLOTS < RANKS;
  endfunction

  // Tenants of the build. The map keeps eight tenants whatever the build; the registers of an
  // absent tenant read 0 and ignore writes, and a TENANT_MAP field keeps log2(TENANTS) bits.
  localparam int TENANTS = tq_pkg::NUM_TENANTS;
  localparam int MAX_TENANTS = 8;
  localparam int TENANT_MAP_FIRST = 'h214;
  localparam int TENANT_MAP_LAST = 'h218;
  localparam int TENANT_LIMIT_FIRST = 'h21C;
  localparam int TENANT_LIMIT_LAST = 'h238;

  function automatic int map_bits();
    return $clog2(TENANTS);
  endfunction

  // Bits of a TENANT_MAP word that hold a tenant in this build
  function automatic bit [31:0] map_mask();
    bit [31:0] m = '0;
    for (int k = 0; k < 8; k++) m |= ((32'd1 << map_bits()) - 32'd1) << (4 * k);
    return m;
  endfunction

  function automatic bit [31:0] tenant_bits();
    return (32'd1 << TENANTS) - 32'd1;
  endfunction

  function automatic int shadow_of(int addr);
    return (addr >= 'h500) ? addr - ACTIVE_OFFSET : addr;
  endfunction

  // Shadow or active RANK_ACT_LIMIT of a slot without a rank
  function automatic bit absent_rank_reg(int addr);
    int shadow_addr = shadow_of(addr);
    if (shadow_addr < RANK_LIMIT_FIRST || shadow_addr > RANK_LIMIT_LAST) return 0;
    return !slot_present((shadow_addr - RANK_LIMIT_FIRST) / 4);
  endfunction

  // Shadow or active TENANT_ACT_LIMIT of a tenant the build does not have
  function automatic bit absent_tenant_reg(int addr);
    int shadow_addr = shadow_of(addr);
    if (shadow_addr < TENANT_LIMIT_FIRST || shadow_addr > TENANT_LIMIT_LAST) return 0;
    return (shadow_addr - TENANT_LIMIT_FIRST) / 4 >= TENANTS;
  endfunction

  function automatic bit absent_reg(int addr);
    return absent_rank_reg(addr) || absent_tenant_reg(addr);
  endfunction

  function automatic bit is_map_reg(int addr);
    int shadow_addr = shadow_of(addr);
    return shadow_addr >= TENANT_MAP_FIRST && shadow_addr <= TENANT_MAP_LAST;
  endfunction

  class field_def;
    string name;
    int msb;
    int lsb;
    bit [31:0] reset;

    function new(string name, int msb, int lsb, bit [31:0] reset);
      this.name  = name;
      this.msb   = msb;
      this.lsb   = lsb;
      this.reset = reset;
    endfunction

    function bit [31:0] mask();
      bit [32:0] ones;
      ones = (33'd1 << (msb - lsb + 1)) - 33'd1;
      return ones[31:0] << lsb;
    endfunction
  endclass

  class reg_def;
    string name;
    int offset;
    access_e access;
    field_def fields[$];

    function new(string name, int offset, access_e access);
      this.name   = name;
      this.offset = offset;
      this.access = access;
    endfunction

    function bit [31:0] mask();
      bit [31:0] m = '0;
      foreach (fields[i]) m |= fields[i].mask();
      return m;
    endfunction

    function bit [31:0] reset_word();
      bit [31:0] w = '0;
      foreach (fields[i]) w |= fields[i].reset << fields[i].lsb;
      return w;
    endfunction

    function field_def find(string field_name);
      foreach (fields[i]) if (fields[i].name == field_name) return fields[i];
      $fatal(1, "reference has no field %s.%s", name, field_name);
      return null;
    endfunction
  endclass

  class csr_ref;
    reg_def regs[$];
    reg_def by_name[string];
    reg_def by_offset[int];

    // REGISTER STATE
    bit [31:0] shadow[int];  // by shadow offset
    bit [31:0] active[int];  // by shadow offset
    bit [31:0] snapshot[int];
    bit [31:0] work[int];
    bit [31:0] recip;
    longint unsigned windows;
    bit pending;
    bit [NUM_FLAGS-1:0] flags;
    bit [31:0] clamp_count;
    bit [NUM_CAUSES-1:0] int_status;
    bit [NUM_CAUSES-1:0] int_enable;
    bit [MAX_TENANTS-1:0] tenant_int_enable;

    // RESULT OF THE LAST SANITIZE
    bit [NUM_FLAGS-1:0] new_flags;
    int unsigned new_count;
    bit [31:0] new_recip;
    longint unsigned new_windows;

    function new();
      build();
      reset();
    endfunction

    // MAP, ROW BY ROW FROM THE REGISTER TABLE
    function void row(int offset, string name, int count, string field, int msb, int lsb,
                      access_e access, int unsigned resets[]);
      for (int i = 0; i < count; i++) begin
        string  reg_name;
        reg_def r;
        reg_name = (count > 1) ? $sformatf("%s%0d", name, i) : name;
        if (!by_name.exists(reg_name)) begin
          r = new(reg_name, offset + 4 * i, access);
          regs.push_back(r);
          by_name[reg_name]   = r;
          by_offset[r.offset] = r;
        end
        r = by_name[reg_name];
        begin
          field_def f;
          f = new(field, msb, lsb, (resets.size() == 1) ? resets[0] : resets[i]);
          r.fields.push_back(f);
        end
      end
    endfunction

    function void build();
      row('h000, "ID", 1, "ID", 31, 0, ACC_RO, '{32'h5451_0100});
      row('h004, "CTRL", 1, "COMMIT", 0, 0, ACC_W1S, '{0});
      row('h008, "STATUS", 1, "COMMIT_PENDING", 0, 0, ACC_RO, '{0});
      row('h008, "STATUS", 1, "EMERGENCY", 1, 1, ACC_RO, '{0});
      row('h008, "STATUS", 1, "PWR_SRC", 3, 2, ACC_RO, '{2});
      row('h008, "STATUS", 1, "TEMP_LOST", 5, 4, ACC_RO, '{3});
      row('h008, "STATUS", 1, "STEP0", 10, 8, ACC_RO, '{0});
      row('h008, "STATUS", 1, "STEP1", 14, 12, ACC_RO, '{0});
      row('h008, "STATUS", 1, "LOOP_SAFE", 15, 15, ACC_RO, '{0});
      row('h008, "STATUS", 1, "CREDIT_IN_FORCE", 16, 16, ACC_RO, '{0});
      row('h00C, "CLAMP_FLAGS0", 1, "FLAGS", 31, 0, ACC_W1C, '{0});
      row('h010, "CLAMP_FLAGS1", 1, "FLAGS", 31, 0, ACC_W1C, '{0});
      row('h014, "CLAMP_COUNT", 1, "COUNT", 31, 0, ACC_WC, '{0});
      row('h018, "INT_STATUS", 1, "CAUSE", 13, 0, ACC_W1C, '{0});
      row('h01C, "INT_ENABLE", 1, "ENABLE", 13, 0, ACC_RW, '{0});
      row('h020, "EST_RECIP", 1, "RECIP", 31, 0, ACC_RO, '{262144});
      row('h024, "TENANT_INT_ENABLE", 1, "ENABLE", 7, 0, ACC_RW, '{0});
      row('h028, "CLAMP_FLAGS2", 1, "FLAGS", 2, 0, ACC_W1C, '{0});
      row('h100, "MODE", 1, "MODE", 5, 0, ACC_RW, '{0});
      row('h104, "WINDOW", 1, "BUCKET_LEN", 8, 0, ACC_RW, '{64});
      row('h108, "EST_PERIOD", 1, "PERIOD", 19, 0, ACC_RW, '{16384});
      row('h10C, "TIMING", 1, "TFAW", 7, 0, ACC_RW, '{32});
      row('h10C, "TIMING", 1, "TRRD_S", 15, 8, ACC_RW, '{8});
      row('h10C, "TIMING", 1, "TRRD_L", 23, 16, ACC_RW, '{13});
      row('h110, "RANK_ACT_LIMIT", 8, "LIMIT", 15, 0, ACC_RW, '{1024});
      row('h130, "SUBCH_ACT_LIMIT", 2, "LIMIT", 15, 0, ACC_RW, '{2048});
      row('h138, "CHAN_ACT_LIMIT", 1, "LIMIT", 15, 0, ACC_RW, '{4096});
      row('h13C, "MIN_SHARE", 1, "SHARE", 15, 0, ACC_RW, '{8});
      row('h140, "RD_CAP", 2, "RATE", 9, 0, ACC_RW, '{512});
      row('h140, "RD_CAP", 2, "DEPTH", 25, 16, ACC_RW, '{64});
      row('h148, "WR_CAP", 2, "RATE", 9, 0, ACC_RW, '{512});
      row('h148, "WR_CAP", 2, "DEPTH", 25, 16, ACC_RW, '{64});
      row('h150, "RAMP", 1, "ACT_STEP", 15, 0, ACC_RW, '{64});
      row('h150, "RAMP", 1, "RATE_STEP", 25, 16, ACC_RW, '{32});
      row('h154, "EMER_CFG", 1, "FILTER", 1, 0, ACC_RW, '{1});
      row('h158, "EMER_ACT_LIMIT", 1, "LIMIT", 15, 0, ACC_RW, '{16});
      row('h15C, "EMER_COL_RATE", 1, "RD_RATE", 9, 0, ACC_RW, '{64});
      row('h15C, "EMER_COL_RATE", 1, "WR_RATE", 25, 16, ACC_RW, '{64});
      row('h160, "STARVE_BOUND", 1, "BOUND", 15, 0, ACC_RW, '{1024});
      row('h164, "REF_CFG0", 1, "TREFI", 15, 0, ACC_RW, '{1248});
      row('h164, "REF_CFG0", 1, "POSTPONE", 19, 16, ACC_RW, '{4});
      row('h164, "REF_CFG0", 1, "PULLIN", 23, 20, ACC_RW, '{4});
      row('h168, "REF_CFG1", 1, "PULLIN_TIMEOUT", 15, 0, ACC_RW, '{256});
      row('h16C, "RAA_CFG0", 1, "RAAIMT", 8, 0, ACC_RW, '{32});
      row('h16C, "RAA_CFG0", 1, "RAAMMT", 24, 16, ACC_RW, '{96});
      row('h170, "RAA_CFG1", 1, "REF_DEC", 8, 0, ACC_RW, '{32});
      row('h174, "TEMP_HIGH", 1, "TEMP", 15, 0, ACC_RW, '{'h0550});
      row('h178, "THERM_UP", 4, "TEMP", 15, 0, ACC_RW, '{'h0500, 'h0550, 'h05A0, 'h05F0});
      row('h188, "THERM_CFG", 1, "HYST", 15, 0, ACC_RW, '{'h0020});
      row('h188, "THERM_CFG", 1, "SAFE_STEP", 18, 16, ACC_RW, '{4});
      row('h18C, "THERM_ACT_LIMIT", 4, "LIMIT", 15, 0, ACC_RW, '{512, 256, 128, 64});
      row('h19C, "THERM_COL_RATE", 4, "RD_RATE", 9, 0, ACC_RW, '{384, 256, 128, 64});
      row('h19C, "THERM_COL_RATE", 4, "WR_RATE", 25, 16, ACC_RW, '{384, 256, 128, 64});
      row('h1AC, "PWR_LIMIT", 1, "LIMIT", 15, 0, ACC_RW, '{20000});
      row('h1B0, "PI_GAIN", 1, "KP", 15, 0, ACC_RW, '{'h0100});
      row('h1B0, "PI_GAIN", 1, "KI", 31, 16, ACC_RW, '{'h0800});
      row('h1B4, "PI_CFG", 1, "SETPOINT_STEP", 15, 0, ACC_RW, '{500});
      row('h1B4, "PI_CFG", 1, "SAFE_BUDGET", 31, 16, ACC_RW, '{4096});
      row('h1B8, "PI_LIMITS", 1, "BUDGET_MIN", 15, 0, ACC_RW, '{256});
      row('h1B8, "PI_LIMITS", 1, "BUDGET_MAX", 31, 16, ACC_RW, '{65535});
      row('h1BC, "PT_STATUS_MASK", 1, "MASK", 15, 0, ACC_RW, '{'hFFFF});
      row('h1C0, "PT_RANGE", 1, "MIN", 15, 0, ACC_RW, '{0});
      row('h1C0, "PT_RANGE", 1, "MAX", 31, 16, ACC_RW, '{60000});
      row('h1C4, "PT_SLEW", 1, "SLEW", 15, 0, ACC_RW, '{4000});
      row('h1C8, "PT_TIMING", 1, "STALE", 15, 0, ACC_RW, '{2048});
      row('h1C8, "PT_TIMING", 1, "STUCK", 23, 16, ACC_RW, '{16});
      row('h1CC, "PT_RUNS", 1, "BAD_RUN", 7, 0, ACC_RW, '{4});
      row('h1CC, "PT_RUNS", 1, "GOOD_RUN", 15, 8, ACC_RW, '{8});
      row('h1D0, "TT_STATUS_MASK", 1, "MASK", 15, 0, ACC_RW, '{'hFFFF});
      row('h1D4, "TT_RANGE", 1, "MIN", 15, 0, ACC_RW, '{'hFD80});
      row('h1D4, "TT_RANGE", 1, "MAX", 31, 16, ACC_RW, '{'h07D0});
      row('h1D8, "TT_SLEW", 1, "SLEW", 15, 0, ACC_RW, '{'h0050});
      row('h1DC, "TT_TIMING", 1, "STALE", 15, 0, ACC_RW, '{32768});
      row('h1DC, "TT_TIMING", 1, "STUCK", 23, 16, ACC_RW, '{255});
      row('h1E0, "TT_RUNS", 1, "BAD_RUN", 7, 0, ACC_RW, '{4});
      row('h1E0, "TT_RUNS", 1, "GOOD_RUN", 15, 8, ACC_RW, '{8});
      row('h1E4, "EW_CMD0", 1, "ACT", 15, 0, ACC_RW, '{2000});
      row('h1E4, "EW_CMD0", 1, "RD", 31, 16, ACC_RW, '{1200});
      row('h1E8, "EW_CMD1", 1, "WR", 15, 0, ACC_RW, '{1400});
      row('h1EC, "EW_REF", 1, "AB", 15, 0, ACC_RW, '{40000});
      row('h1EC, "EW_REF", 1, "SB", 31, 16, ACC_RW, '{6000});
      row('h1F0, "EW_BG0", 1, "ACTIVE", 15, 0, ACC_RW, '{600});
      row('h1F0, "EW_BG0", 1, "PD", 31, 16, ACC_RW, '{250});
      row('h1F4, "EW_BG1", 1, "SR", 15, 0, ACC_RW, '{60});
      row('h1F8, "PD_IDLE", 1, "CYCLES", 15, 0, ACC_RW, '{512});
      row('h1FC, "CREDIT_CFG", 1, "DEPTH", 19, 0, ACC_RW, '{16384});
      row('h1FC, "CREDIT_CFG", 1, "BUDGET_STEP", 31, 20, ACC_RW, '{16});
      row('h200, "POOL_CTRL", 1, "ENABLE", 0, 0, ACC_RW, '{0});
      row('h200, "POOL_CTRL", 1, "MASTER", 1, 1, ACC_RW, '{0});
      row('h204, "POOL_STEP", 1, "STEP", 12, 0, ACC_RW, '{250});
      row('h204, "POOL_STEP", 1, "MARGIN", 31, 16, ACC_RW, '{500});
      row('h208, "POOL_BOUNDS", 1, "FLOOR", 15, 0, ACC_RW, '{0});
      row('h208, "POOL_BOUNDS", 1, "MAX_BORROW", 28, 16, ACC_RW, '{4000});
      row('h20C, "POOL_LEASE", 1, "LEASE", 19, 0, ACC_RW, '{1024});
      row('h210, "POOL_ROUND", 1, "ROUND", 15, 0, ACC_RW, '{128});
      row('h214, "TENANT_MAP", 2, "CLASS", 31, 0, ACC_RW, '{0});
      row('h21C, "TENANT_ACT_LIMIT", 8, "LIMIT", 15, 0, ACC_RW, '{4096});
      row('h23C, "RH_HOT", 1, "HOT", 8, 0, ACC_RW, '{64});
      row('h240, "RH_GAP", 1, "GAP", 15, 0, ACC_RW, '{64});
      row('h244, "RH_BURST", 1, "BURST", 7, 0, ACC_RW, '{4});
      row('h800, "THROTTLED_CYCLES", 1, "COUNT", 31, 0, ACC_WC, '{0});
      row('h804, "FORCED_PASSES", 1, "COUNT", 31, 0, ACC_WC, '{0});
      row('h808, "UNRECOGNIZED", 1, "COUNT", 31, 0, ACC_WC, '{0});
      row('h80C, "FALLBACK_EVENTS", 1, "COUNT", 31, 0, ACC_WC, '{0});
      row('h810, "EMERGENCY_EVENTS", 1, "COUNT", 31, 0, ACC_WC, '{0});
      row('h820, "WITHHELD", 24, "COUNT", 31, 0, ACC_WC, '{0});
      row('h880, "PT_REJECT", 5, "COUNT", 31, 0, ACC_WC, '{0});
      row('h8A0, "TT_REJECT", 5, "COUNT", 31, 0, ACC_WC, '{0});
      row('h8C0, "EST_POWER", 1, "MW", 15, 0, ACC_RO, '{0});
      row('h8C4, "TELEM_POWER", 1, "MW", 15, 0, ACC_RO, '{0});
      row('h8C8, "LOOP_BUDGET", 1, "BUDGET", 15, 0, ACC_RO, '{65535});
      row('h8CC, "TEMP_FILT", 1, "DIMM0", 15, 0, ACC_RO, '{0});
      row('h8CC, "TEMP_FILT", 1, "DIMM1", 31, 16, ACC_RO, '{0});
      row('h8D0, "CREDIT_LEVEL", 1, "LEVEL", 31, 0, ACC_RO, '{0});
      row('h8D4, "POOL_LOAN", 1, "BORROWED", 12, 0, ACC_RO, '{0});
      row('h8D4, "POOL_LOAN", 1, "LENT", 31, 16, ACC_RO, '{0});
      row('h8D8, "POOL_LIMIT", 1, "LIMIT", 17, 0, ACC_RO, '{0});
      row('h8DC, "POOL_STATUS", 1, "EPOCH", 3, 0, ACC_RO, '{0});
      row('h8DC, "POOL_STATUS", 1, "REJOIN", 4, 4, ACC_RO, '{1});
      row('h8DC, "POOL_STATUS", 1, "DRAIN", 5, 5, ACC_RO, '{0});
      row('h8DC, "POOL_STATUS", 1, "CLAIM", 28, 16, ACC_RO, '{0});
      row('h8E0, "POOL_TOKENS", 1, "COUNT", 31, 0, ACC_RW, '{0});
      row('h8E4, "POOL_LENDS", 1, "COUNT", 31, 0, ACC_RW, '{0});
      row('h8E8, "POOL_BORROWS", 1, "COUNT", 31, 0, ACC_RW, '{0});
      row('h8EC, "POOL_RECALLS", 1, "COUNT", 31, 0, ACC_RW, '{0});
      row('h8F0, "POOL_EXPIRIES", 1, "COUNT", 31, 0, ACC_RW, '{0});
      row('h8F4, "POOL_REGENS", 1, "COUNT", 31, 0, ACC_RW, '{0});
      row('h8F8, "POOL_DROPPED", 1, "COUNT", 31, 0, ACC_RW, '{0});
      row('h8FC, "POOL_UNKNOWN", 1, "COUNT", 31, 0, ACC_RW, '{0});
      row('h900, "TENANT_WITHHELD", 8, "COUNT", 31, 0, ACC_RW, '{0});
      row('h920, "TENANT_SUM", 8, "SUM", 14, 0, ACC_RO, '{0});
      row('h940, "TENANT_AT_LIMIT", 1, "FLAGS", 7, 0, ACC_W1C, '{0});
      row('h960, "RH_WITHHELD", 8, "COUNT", 31, 0, ACC_RW, '{0});
      row('h980, "RH_DROPPED", 1, "COUNT", 31, 0, ACC_RW, '{0});
      row('h984, "RAA_LEFT_OUT", 2, "COUNT", 31, 0, ACC_RW, '{0});
      row('h98C, "RH_HOT_BANKS", 2, "RANKS", 29, 0, ACC_RO, '{0});
      row('h994, "RH_STATUS", 1, "MMT_REACHED", 0, 0, ACC_W1C, '{0});
      row('h998, "RH_FORCE", 1, "GAP", 15, 0, ACC_RO, '{64});
      row('h998, "RH_FORCE", 1, "HOT", 24, 16, ACC_RO, '{64});
      row('h998, "RH_FORCE", 1, "MODE", 31, 31, ACC_RO, '{0});
      row('hC00, "LOG_STATUS", 1, "COUNT", 6, 0, ACC_RO, '{0});
      row('hC00, "LOG_STATUS", 1, "OVERFLOW", 8, 8, ACC_RO, '{0});
      row('hC04, "LOG_INDEX", 1, "INDEX", 5, 0, ACC_RW, '{0});
      row('hC08, "LOG_DATA_LO", 1, "DATA", 31, 0, ACC_RO, '{0});
      row('hC0C, "LOG_DATA_HI", 1, "DATA", 31, 0, ACC_RO, '{0});
    endfunction

    // CLASSIFICATION
    function bit is_shadow(int offset);
      return (offset >= 'h100) && (offset < 'h400) && by_offset.exists(offset);
    endfunction

    function bit is_stats(int addr);
      return (addr >= STATS_FIRST) && (addr <= STATS_LAST);
    endfunction

    function bit is_mapped(int addr);
      if (is_stats(addr)) return 1;
      if (by_offset.exists(addr)) return 1;
      return (addr >= 'h100 + ACTIVE_OFFSET) && is_shadow(addr - ACTIVE_OFFSET);
    endfunction

    // Bits that keep a write, by shadow offset
    function bit [31:0] writable(int addr);
      if (absent_reg(addr)) return '0;
      if (is_map_reg(addr)) return map_mask();
      return by_offset[addr].mask();
    endfunction

    function bit is_read_only(int addr);
      if (by_offset.exists(addr)) return by_offset[addr].access == ACC_RO;
      return 1;  // active copies
    endfunction

    // A transfer that tq_csr passes to the statistics unit
    function bit forwards(int addr, bit write, bit [2:0] prot);
      return is_stats(addr) && (addr % 4 == 0) && (!write || prot[0]);
    endfunction

    // PSLVERR of a transfer that tq_csr answers itself
    function bit local_error(int addr, bit write, bit [2:0] prot);
      if (addr % 4 != 0) return 1;
      if (write && !prot[0]) return 1;
      if (!is_mapped(addr)) return 1;
      if (write && !is_stats(addr) && is_read_only(addr)) return 1;
      return 0;
    endfunction

    // STATE
    function void reset();
      foreach (regs[i]) begin
        if (is_shadow(regs[i].offset)) begin
          shadow[regs[i].offset] = absent_reg(regs[i].offset) ? '0 : regs[i].reset_word();
          active[regs[i].offset] = shadow[regs[i].offset];
        end
      end
      recip             = by_name["EST_RECIP"].reset_word();
      windows           = 16;
      pending           = 0;
      flags             = '0;
      clamp_count       = '0;
      int_status        = '0;
      int_enable        = '0;
      tenant_int_enable = '0;
    endfunction

    function bit [31:0] read(int addr, bit [31:0] status_inputs);
      if (addr % 4 != 0 || !is_mapped(addr)) return '0;
      case (addr)
        'h000: return by_name["ID"].reset_word();
        'h004: return 32'(pending);
        'h008: return status_inputs | 32'(pending);
        'h00C: return flags[31:0];
        'h010: return flags[63:32];
        'h028: return 32'(flags[NUM_FLAGS-1:64]);
        'h014: return clamp_count;
        'h018: return 32'(int_status);
        'h01C: return 32'(int_enable);
        RECIP_OFFSET: return recip;
        TENANT_INT_ENABLE_OFFSET: return 32'(tenant_int_enable);
        default: ;
      endcase
      if (is_shadow(addr)) return shadow[addr];
      if (addr >= ACTIVE_OFFSET && is_shadow(addr - ACTIVE_OFFSET))
        return active[addr-ACTIVE_OFFSET];
      return '0;
    endfunction

    static function bit [31:0] byte_mask(bit [3:0] strb);
      return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    endfunction

    // Applies a write that completed without error; returns 1 for an accepted commit request
    function bit write(int addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] bm;
      bm = byte_mask(strb);
      case (addr)
        'h004: begin
          if (strb[0] && data[0] && !pending) begin
            pending  = 1;
            snapshot = shadow;
            return 1;
          end
        end
        'h00C: flags[31:0] &= ~(data & bm);
        'h010: flags[63:32] &= ~(data & bm);
        'h028: flags[NUM_FLAGS-1:64] &= ~(data[NUM_FLAGS-65:0] & bm[NUM_FLAGS-65:0]);
        'h014: clamp_count &= ~bm;
        'h018: int_status &= ~(data[NUM_CAUSES-1:0] & bm[NUM_CAUSES-1:0]);
        'h01C:
        int_enable = (int_enable & ~bm[NUM_CAUSES-1:0]) | (data[NUM_CAUSES-1:0] & bm[NUM_CAUSES-1:0]);
        TENANT_INT_ENABLE_OFFSET: begin
          tenant_int_enable = ((tenant_int_enable & ~bm[7:0]) | (data[7:0] & bm[7:0])) &
              tenant_bits()[7:0];
        end
        default: begin
          if (is_shadow(addr)) begin
            shadow[addr] = ((shadow[addr] & ~bm) | (data & bm)) & writable(addr);
          end
        end
      endcase
      return 0;
    endfunction

    // FIELD ACCESS ON THE WORKING SET
    function longint unsigned get(string reg_name, string field_name);
      reg_def    r;
      field_def  f;
      bit [31:0] value;
      r = by_name[reg_name];
      f = r.find(field_name);
      value = (work[r.offset] & f.mask()) >> f.lsb;
      return value;
    endfunction

    function void put(string reg_name, string field_name, longint unsigned value);
      reg_def r;
      field_def f;
      bit [31:0] v;
      r = by_name[reg_name];
      f = r.find(field_name);
      v = 32'(value) << f.lsb;
      work[r.offset] = (work[r.offset] & ~f.mask()) | (v & f.mask());
    endfunction

    function longint unsigned get_snapshot(string reg_name, string field_name);
      reg_def   r;
      field_def f;
      r = by_name[reg_name];
      f = r.find(field_name);
      return (snapshot[r.offset] & f.mask()) >> f.lsb;
    endfunction

    function longint unsigned active_field(string reg_name, string field_name);
      reg_def    r;
      field_def  f;
      bit [31:0] value;
      r = by_name[reg_name];
      f = r.find(field_name);
      value = (active[r.offset] & f.mask()) >> f.lsb;
      return value;
    endfunction

    static function longint unsigned lmin(longint unsigned a, longint unsigned b);
      return (a < b) ? a : b;
    endfunction

    static function longint unsigned lmax(longint unsigned a, longint unsigned b);
      return (a > b) ? a : b;
    endfunction

    static function longint signed16(longint unsigned v);
      return (v >= 'h8000) ? longint'(v) - 'h10000 : longint'(v);
    endfunction

    // Zero becomes 1
    function void rule_nonzero(string reg_name, string field_name);
      put(reg_name, field_name, lmax(get(reg_name, field_name), 1));
    endfunction

    // Zero becomes 1, above 512 becomes 512
    function void rule_rate(string reg_name, string field_name);
      put(reg_name, field_name, lmin(lmax(get(reg_name, field_name), 1), 512));
    endfunction

    // A rule that changed its field sets its own flag and adds one to the count
    function void count_rule(bit changed, int flag);
      if (!changed) return;
      new_flags[flag] = 1'b1;
      new_count++;
    endfunction

    // Bit of the clamp flag registers for a field, -1 for a field without a rule
    function int flag_of(string reg_name, string field_name);
      for (int i = 0; i < 8; i++) if (reg_name == $sformatf("RANK_ACT_LIMIT%0d", i)) return 5 + i;
      for (int i = 0; i < 8; i++)
      if (reg_name == $sformatf("TENANT_ACT_LIMIT%0d", i)) return 55 + i;
      for (int i = 0; i < 2; i++) begin
        if (reg_name == $sformatf("SUBCH_ACT_LIMIT%0d", i)) return 13 + i;
        if (reg_name == $sformatf("RD_CAP%0d", i)) return (field_name == "RATE") ? 17 + i : 21;
        if (reg_name == $sformatf("WR_CAP%0d", i)) return (field_name == "RATE") ? 19 + i : 21;
      end
      for (int i = 0; i < 4; i++) begin
        if (reg_name == $sformatf("THERM_UP%0d", i)) return 33;
        if (reg_name == $sformatf("THERM_ACT_LIMIT%0d", i)) return 34;
        if (reg_name == $sformatf("THERM_COL_RATE%0d", i)) return 35;
      end
      case (reg_name)
        "WINDOW": return 0;
        "EST_PERIOD": return 1;
        "TIMING": return (field_name == "TRRD_S") ? 2 : (field_name == "TRRD_L") ? 3 : 4;
        "CHAN_ACT_LIMIT": return 15;
        "MIN_SHARE": return 16;
        "RAMP": return 22;
        "EMER_ACT_LIMIT": return 23;
        "EMER_COL_RATE": return 24;
        "STARVE_BOUND": return 25;
        "REF_CFG0": return (field_name == "TREFI") ? 26 : (field_name == "POSTPONE") ? 27 : 28;
        "REF_CFG1": return 29;
        "RAA_CFG0": return (field_name == "RAAIMT") ? 30 : 31;
        "RAA_CFG1": return 32;
        "THERM_CFG": return (field_name == "SAFE_STEP") ? 36 : -1;
        "PWR_LIMIT": return 37;
        "PI_CFG": return (field_name == "SETPOINT_STEP") ? 38 : 39;
        "PI_LIMITS": return 39;
        "PT_RANGE": return (field_name == "MIN") ? 40 : -1;
        "PT_SLEW": return 40;
        "PT_TIMING", "PT_RUNS": return 41;
        "TT_RANGE": return (field_name == "MIN") ? 42 : -1;
        "TT_SLEW": return 42;
        "TT_TIMING", "TT_RUNS": return 43;
        "PD_IDLE": return 44;
        "CREDIT_CFG": return (field_name == "DEPTH") ? 48 : 49;
        "POOL_STEP": return (field_name == "STEP") ? 50 : -1;
        "POOL_BOUNDS": return (field_name == "FLOOR") ? 51 : 52;
        "POOL_ROUND": return 53;
        "POOL_LEASE": return 54;
        "RH_GAP": return 64;
        "RH_BURST": return 65;
        default: return -1;
      endcase
    endfunction

    // SANITIZER
    // Applies the rules to the snapshot in the order of the specification, with plain division.
    function void sanitize();
      longint unsigned bucket_len, window, period, tfaw, ceiling, chan, rank_min;
      longint unsigned subch[2];
      longint unsigned share_own, share_subch, share_chan, bound_own, bound_caps, rate_min;
      longint unsigned budget_min, budget_max, safe_budget, heaviest;
      longint unsigned hot_own, hot_mmt;

      work = snapshot;

      bucket_len = lmin(lmax(get("WINDOW", "BUCKET_LEN"), 4), 256);
      put("WINDOW", "BUCKET_LEN", bucket_len);
      window = 16 * bucket_len;

      put("TIMING", "TRRD_S", lmax(get("TIMING", "TRRD_S"), 8));
      put("TIMING", "TRRD_L", lmax(get("TIMING", "TRRD_L"), get("TIMING", "TRRD_S")));
      put("TIMING", "TFAW", lmax(get("TIMING", "TFAW"), get("TIMING", "TRRD_L")));
      tfaw   = get("TIMING", "TFAW");

      period = get("EST_PERIOD", "PERIOD");
      if (period == 0) period = window;
      else period = ((period + window - 1) / window) * window;
      if (period > PERIOD_MAX) period = (PERIOD_MAX / window) * window;
      put("EST_PERIOD", "PERIOD", period);
      new_recip = 32'((64'd1 << 32) / period);
      new_windows = period / window;

      ceiling = lmin(window, 4 * ((8 * window + tfaw - 1) / tfaw));

      chan = lmin(lmax(get("CHAN_ACT_LIMIT", "LIMIT"), 1), 4 * ceiling);
      put("CHAN_ACT_LIMIT", "LIMIT", chan);
      for (int s = 0; s < 2; s++) begin
        string name = $sformatf("SUBCH_ACT_LIMIT%0d", s);
        subch[s] = lmin(lmin(lmax(get(name, "LIMIT"), 1), 2 * ceiling), chan);
        put(name, "LIMIT", subch[s]);
      end
      rank_min = 'hFFFF;
      for (int i = 0; i < 2 * RANK_SLOTS; i++) begin
        string name = $sformatf("RANK_ACT_LIMIT%0d", i);
        longint unsigned limit;
        if (!slot_present(i)) continue;
        limit = lmin(lmin(lmax(get(name, "LIMIT"), 1), ceiling), subch[i/RANK_SLOTS]);
        put(name, "LIMIT", limit);
        rank_min = lmin(rank_min, limit);
      end
      share_own   = lmin(lmax(get("MIN_SHARE", "SHARE"), 1), rank_min);
      // Consistency: the shares of a subchannel's ranks within the smaller subchannel limit, and
      // those of the channel's ranks within the channel limit
      share_subch = lmin(share_own, lmax(lmin(subch[0], subch[1]) / RANKS, 1));
      share_chan  = lmin(share_subch, lmax(chan / (2 * RANKS), 1));
      put("MIN_SHARE", "SHARE", share_chan);

      for (int s = 0; s < 2; s++) begin
        rule_rate($sformatf("RD_CAP%0d", s), "RATE");
        rule_rate($sformatf("WR_CAP%0d", s), "RATE");
        put($sformatf("RD_CAP%0d", s), "DEPTH", lmax(get($sformatf("RD_CAP%0d", s), "DEPTH"), 2));
        put($sformatf("WR_CAP%0d", s), "DEPTH", lmax(get($sformatf("WR_CAP%0d", s), "DEPTH"), 2));
      end
      rule_nonzero("RAMP", "ACT_STEP");
      rule_nonzero("RAMP", "RATE_STEP");
      put("EMER_ACT_LIMIT", "LIMIT", lmin(lmax(get("EMER_ACT_LIMIT", "LIMIT"), 1), ceiling));
      rule_rate("EMER_COL_RATE", "RD_RATE");
      rule_rate("EMER_COL_RATE", "WR_RATE");
      bound_own = lmax(get("STARVE_BOUND", "BOUND"), 16);
      // Consistency: the slowest read or write cap serves one command of each rank of a subchannel
      rate_min  = 512;
      for (int s = 0; s < 2; s++) begin
        rate_min = lmin(rate_min, get($sformatf("RD_CAP%0d", s), "RATE"));
        rate_min = lmin(rate_min, get($sformatf("WR_CAP%0d", s), "RATE"));
      end
      bound_caps = lmax(bound_own, (256 * RANKS + rate_min - 1) / rate_min);
      put("STARVE_BOUND", "BOUND", bound_caps);
      put("REF_CFG0", "TREFI", lmax(get("REF_CFG0", "TREFI"), 64));
      put("REF_CFG0", "POSTPONE", lmin(lmax(get("REF_CFG0", "POSTPONE"), 1), 8));
      put("REF_CFG0", "PULLIN", lmin(get("REF_CFG0", "PULLIN"), 8));
      rule_nonzero("REF_CFG1", "PULLIN_TIMEOUT");
      rule_nonzero("RAA_CFG0", "RAAIMT");
      put("RAA_CFG0", "RAAMMT", lmax(get("RAA_CFG0", "RAAMMT"), get("RAA_CFG0", "RAAIMT")));
      put("RAA_CFG1", "REF_DEC", lmin(get("RAA_CFG1", "REF_DEC"), get("RAA_CFG0", "RAAMMT")));
      // RH_HOT against the sanitized RAAMMT, with its own flag and count
      hot_own = lmax(get("RH_HOT", "HOT"), 1);
      hot_mmt = hot_own;
      if (hot_own >= get("RAA_CFG0", "RAAMMT")) hot_mmt = lmax(get("RAA_CFG0", "RAAMMT") - 1, 1);
      put("RH_HOT", "HOT", hot_mmt);
      rule_nonzero("RH_GAP", "GAP");
      rule_nonzero("RH_BURST", "BURST");
      for (int k = 1; k < 4; k++) begin
        longint unsigned previous = get($sformatf("THERM_UP%0d", k - 1), "TEMP");
        longint unsigned value = get($sformatf("THERM_UP%0d", k), "TEMP");
        if (signed16(value) <= signed16(previous))
          put($sformatf("THERM_UP%0d", k), "TEMP", (previous + 1) & 'hFFFF);
      end
      put("THERM_CFG", "SAFE_STEP", lmin(get("THERM_CFG", "SAFE_STEP"), 4));
      for (int k = 0; k < 4; k++) begin
        string name = $sformatf("THERM_ACT_LIMIT%0d", k);
        put(name, "LIMIT", lmin(lmax(get(name, "LIMIT"), 1), ceiling));
        rule_rate($sformatf("THERM_COL_RATE%0d", k), "RD_RATE");
        rule_rate($sformatf("THERM_COL_RATE%0d", k), "WR_RATE");
      end
      rule_nonzero("PWR_LIMIT", "LIMIT");
      rule_nonzero("PI_CFG", "SETPOINT_STEP");
      rule_nonzero("PI_LIMITS", "BUDGET_MAX");
      budget_max = get("PI_LIMITS", "BUDGET_MAX");
      budget_min = lmin(get("PI_LIMITS", "BUDGET_MIN"), budget_max);
      put("PI_LIMITS", "BUDGET_MIN", budget_min);
      safe_budget = lmin(lmax(get("PI_CFG", "SAFE_BUDGET"), budget_min), budget_max);
      put("PI_CFG", "SAFE_BUDGET", safe_budget);
      // One cycle of the heaviest throttled class on all four lanes
      heaviest = lmax(lmax(get("EW_CMD0", "ACT"), get("EW_CMD0", "RD")), get("EW_CMD1", "WR"));
      put("CREDIT_CFG", "DEPTH", lmax(get("CREDIT_CFG", "DEPTH"), 4 * heaviest));
      rule_nonzero("CREDIT_CFG", "BUDGET_STEP");
      put("PT_RANGE", "MIN", lmin(get("PT_RANGE", "MIN"), get("PT_RANGE", "MAX")));
      rule_nonzero("PT_SLEW", "SLEW");
      rule_nonzero("PT_TIMING", "STALE");
      rule_nonzero("PT_TIMING", "STUCK");
      rule_nonzero("PT_RUNS", "BAD_RUN");
      rule_nonzero("PT_RUNS", "GOOD_RUN");
      if (signed16(get("TT_RANGE", "MIN")) > signed16(get("TT_RANGE", "MAX"))) begin
        put("TT_RANGE", "MIN", get("TT_RANGE", "MAX"));
      end
      rule_nonzero("TT_SLEW", "SLEW");
      rule_nonzero("TT_TIMING", "STALE");
      rule_nonzero("TT_TIMING", "STUCK");
      rule_nonzero("TT_RUNS", "BAD_RUN");
      rule_nonzero("TT_RUNS", "GOOD_RUN");
      rule_nonzero("PD_IDLE", "CYCLES");
      // Pool fields, the floor against the sanitized limit and the lease against the sanitized round
      rule_nonzero("POOL_STEP", "STEP");
      put("POOL_BOUNDS", "FLOOR", lmin(get("POOL_BOUNDS", "FLOOR"), get("PWR_LIMIT", "LIMIT")));
      rule_nonzero("POOL_BOUNDS", "MAX_BORROW");
      put("POOL_ROUND", "ROUND", lmax(get("POOL_ROUND", "ROUND"), 8));
      put("POOL_LEASE", "LEASE", lmax(get("POOL_LEASE", "LEASE"), get("POOL_ROUND", "ROUND")));
      // Tenant limits: zero becomes 1, above 4C becomes 4C, and under the static budget (MODE bit
      // 0) above the sanitized channel limit becomes that limit
      for (int t = 0; t < TENANTS; t++) begin
        string name = $sformatf("TENANT_ACT_LIMIT%0d", t);
        longint unsigned limit = lmin(lmax(get(name, "LIMIT"), 1), 4 * ceiling);
        if (get("MODE", "MODE") & 1) limit = lmin(limit, chan);
        put(name, "LIMIT", limit);
      end

      // A field is clamped when its committed value differs from the snapshot. MIN_SHARE,
      // STARVE_BOUND and RH_HOT count each rule that changed them, with its own flag.
      new_flags = '0;
      new_count = 0;
      count_rule(share_own != get_snapshot("MIN_SHARE", "SHARE"), 16);
      count_rule(share_subch != share_own, 45);
      count_rule(share_chan != share_subch, 46);
      count_rule(bound_own != get_snapshot("STARVE_BOUND", "BOUND"), 25);
      count_rule(bound_caps != bound_own, 47);
      count_rule(hot_own != get_snapshot("RH_HOT", "HOT"), 63);
      count_rule(hot_mmt != hot_own, 66);
      foreach (regs[i]) begin
        if (!is_shadow(regs[i].offset)) continue;
        if (regs[i].name inside {"MIN_SHARE", "STARVE_BOUND", "RH_HOT"}) continue;
        foreach (regs[i].fields[j]) begin
          bit [31:0] m = regs[i].fields[j].mask();
          if ((work[regs[i].offset] & m) != (snapshot[regs[i].offset] & m)) begin
            int bit_index = flag_of(regs[i].name, regs[i].fields[j].name);
            new_count++;
            if (bit_index < 0)
              $fatal(
                  1,
                  "reference changed %s.%s, which has no rule",
                  regs[i].name,
                  regs[i].fields[j].name
              );
            else new_flags[bit_index] = 1'b1;
          end
        end
      end
    endfunction

    // The commit cycle, after any write of the same cycle
    function void commit();
      sanitize();
      active  = work;
      recip   = new_recip;
      windows = new_windows;
      flags |= new_flags;
      clamp_count += new_count;
      int_status[0] |= (new_flags != '0);
      int_status[1] = 1'b1;
      pending       = 0;
    endfunction
  endclass

endpackage
