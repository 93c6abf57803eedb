// Field placement of the shadow and active register words and their reset values.
package tq_csr_pkg;
  import tq_pkg::*;

  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned NUM_WORDS = 82;  // 0x100 to 0x244

  localparam int unsigned WINDOWS_W = 14;  // windows per estimation period, 1 to 16383
  localparam int unsigned CLAMP_SUM_W = 7;  // fields and consistency rules clamped by one commit, 0 to 94

  // Rank r of subchannel s has the index 4s + r in the register map and the event log whatever the
  // build's rank count, so a build with fewer ranks leaves the upper slots empty.
  localparam int unsigned RANK_SLOTS = 4;

  // Tenant u keeps the index u in every build. A TENANT_MAP field is a nibble, of which a build
  // keeps the low log2(NUM_TENANTS) bits.
  localparam int unsigned CLASSES_PER_WORD = 8;
  localparam int unsigned MAP_FIELD_W = 4;
  localparam int unsigned MAP_BITS = $clog2(NUM_TENANTS);

  typedef logic [NUM_WORDS-1:0][WORD_W-1:0] words_t;

  // WORD INDICES
  localparam int unsigned W_MODE = 0;
  localparam int unsigned W_WINDOW = 1;
  localparam int unsigned W_EST_PERIOD = 2;
  localparam int unsigned W_TIMING = 3;
  localparam int unsigned W_RANK_ACT_LIMIT0 = 4;
  localparam int unsigned W_SUBCH_ACT_LIMIT0 = 12;
  localparam int unsigned W_CHAN_ACT_LIMIT = 14;
  localparam int unsigned W_MIN_SHARE = 15;
  localparam int unsigned W_RD_CAP0 = 16;
  localparam int unsigned W_WR_CAP0 = 18;
  localparam int unsigned W_RAMP = 20;
  localparam int unsigned W_EMER_CFG = 21;
  localparam int unsigned W_EMER_ACT_LIMIT = 22;
  localparam int unsigned W_EMER_COL_RATE = 23;
  localparam int unsigned W_STARVE_BOUND = 24;
  localparam int unsigned W_REF_CFG0 = 25;
  localparam int unsigned W_REF_CFG1 = 26;
  localparam int unsigned W_RAA_CFG0 = 27;
  localparam int unsigned W_RAA_CFG1 = 28;
  localparam int unsigned W_TEMP_HIGH = 29;
  localparam int unsigned W_THERM_UP0 = 30;
  localparam int unsigned W_THERM_CFG = 34;
  localparam int unsigned W_THERM_ACT_LIMIT0 = 35;
  localparam int unsigned W_THERM_COL_RATE0 = 39;
  localparam int unsigned W_PWR_LIMIT = 43;
  localparam int unsigned W_PI_GAIN = 44;
  localparam int unsigned W_PI_CFG = 45;
  localparam int unsigned W_PI_LIMITS = 46;
  localparam int unsigned W_PT_STATUS_MASK = 47;
  localparam int unsigned W_PT_RANGE = 48;
  localparam int unsigned W_PT_SLEW = 49;
  localparam int unsigned W_PT_TIMING = 50;
  localparam int unsigned W_PT_RUNS = 51;
  localparam int unsigned W_TT_STATUS_MASK = 52;
  localparam int unsigned W_TT_RANGE = 53;
  localparam int unsigned W_TT_SLEW = 54;
  localparam int unsigned W_TT_TIMING = 55;
  localparam int unsigned W_TT_RUNS = 56;
  localparam int unsigned W_EW_CMD0 = 57;
  localparam int unsigned W_EW_CMD1 = 58;
  localparam int unsigned W_EW_REF = 59;
  localparam int unsigned W_EW_BG0 = 60;
  localparam int unsigned W_EW_BG1 = 61;
  localparam int unsigned W_PD_IDLE = 62;
  localparam int unsigned W_CREDIT_CFG = 63;
  localparam int unsigned W_POOL_CTRL = 64;
  localparam int unsigned W_POOL_STEP = 65;
  localparam int unsigned W_POOL_BOUNDS = 66;
  localparam int unsigned W_POOL_LEASE = 67;
  localparam int unsigned W_POOL_ROUND = 68;
  localparam int unsigned W_TENANT_MAP0 = 69;
  localparam int unsigned W_TENANT_ACT_LIMIT0 = 71;
  localparam int unsigned W_RH_HOT = 79;
  localparam int unsigned W_RH_GAP = 80;
  localparam int unsigned W_RH_BURST = 81;

  // RESET VALUES
  localparam words_t RESET_WORDS = {
    32'h0000_0004,  // RH_BURST
    32'h0000_0040,  // RH_GAP
    32'h0000_0040,  // RH_HOT
    32'h0000_1000,  // TENANT_ACT_LIMIT7
    32'h0000_1000,  // TENANT_ACT_LIMIT6
    32'h0000_1000,  // TENANT_ACT_LIMIT5
    32'h0000_1000,  // TENANT_ACT_LIMIT4
    32'h0000_1000,  // TENANT_ACT_LIMIT3
    32'h0000_1000,  // TENANT_ACT_LIMIT2
    32'h0000_1000,  // TENANT_ACT_LIMIT1
    32'h0000_1000,  // TENANT_ACT_LIMIT0
    32'h0000_0000,  // TENANT_MAP1
    32'h0000_0000,  // TENANT_MAP0
    32'h0000_0080,  // POOL_ROUND
    32'h0000_0400,  // POOL_LEASE
    32'h0FA0_0000,  // POOL_BOUNDS
    32'h01F4_00FA,  // POOL_STEP
    32'h0000_0000,  // POOL_CTRL
    32'h0100_4000,  // CREDIT_CFG
    32'h0000_0200,  // PD_IDLE
    32'h0000_003C,  // EW_BG1
    32'h00FA_0258,  // EW_BG0
    32'h1770_9C40,  // EW_REF
    32'h0000_0578,  // EW_CMD1
    32'h04B0_07D0,  // EW_CMD0
    32'h0000_0804,  // TT_RUNS
    32'h00FF_8000,  // TT_TIMING
    32'h0000_0050,  // TT_SLEW
    32'h07D0_FD80,  // TT_RANGE
    32'h0000_FFFF,  // TT_STATUS_MASK
    32'h0000_0804,  // PT_RUNS
    32'h0010_0800,  // PT_TIMING
    32'h0000_0FA0,  // PT_SLEW
    32'hEA60_0000,  // PT_RANGE
    32'h0000_FFFF,  // PT_STATUS_MASK
    32'hFFFF_0100,  // PI_LIMITS
    32'h1000_01F4,  // PI_CFG
    32'h0800_0100,  // PI_GAIN
    32'h0000_4E20,  // PWR_LIMIT
    32'h0040_0040,  // THERM_COL_RATE3
    32'h0080_0080,  // THERM_COL_RATE2
    32'h0100_0100,  // THERM_COL_RATE1
    32'h0180_0180,  // THERM_COL_RATE0
    32'h0000_0040,  // THERM_ACT_LIMIT3
    32'h0000_0080,  // THERM_ACT_LIMIT2
    32'h0000_0100,  // THERM_ACT_LIMIT1
    32'h0000_0200,  // THERM_ACT_LIMIT0
    32'h0004_0020,  // THERM_CFG
    32'h0000_05F0,  // THERM_UP3
    32'h0000_05A0,  // THERM_UP2
    32'h0000_0550,  // THERM_UP1
    32'h0000_0500,  // THERM_UP0
    32'h0000_0550,  // TEMP_HIGH
    32'h0000_0020,  // RAA_CFG1
    32'h0060_0020,  // RAA_CFG0
    32'h0000_0100,  // REF_CFG1
    32'h0044_04E0,  // REF_CFG0
    32'h0000_0400,  // STARVE_BOUND
    32'h0040_0040,  // EMER_COL_RATE
    32'h0000_0010,  // EMER_ACT_LIMIT
    32'h0000_0001,  // EMER_CFG
    32'h0020_0040,  // RAMP
    32'h0040_0200,  // WR_CAP1
    32'h0040_0200,  // WR_CAP0
    32'h0040_0200,  // RD_CAP1
    32'h0040_0200,  // RD_CAP0
    32'h0000_0008,  // MIN_SHARE
    32'h0000_1000,  // CHAN_ACT_LIMIT
    32'h0000_0800,  // SUBCH_ACT_LIMIT1
    32'h0000_0800,  // SUBCH_ACT_LIMIT0
    32'h0000_0400,  // RANK_ACT_LIMIT7
    32'h0000_0400,  // RANK_ACT_LIMIT6
    32'h0000_0400,  // RANK_ACT_LIMIT5
    32'h0000_0400,  // RANK_ACT_LIMIT4
    32'h0000_0400,  // RANK_ACT_LIMIT3
    32'h0000_0400,  // RANK_ACT_LIMIT2
    32'h0000_0400,  // RANK_ACT_LIMIT1
    32'h0000_0400,  // RANK_ACT_LIMIT0
    32'h000D_0820,  // TIMING
    32'h0000_4000,  // EST_PERIOD
    32'h0000_0040,  // WINDOW
    32'h0000_0000  // MODE
  };

  localparam logic [RECIP_W-1:0] RESET_RECIP = 32'd262144;  // 2^32 / 16384
  localparam logic [WINDOWS_W-1:0] RESET_WINDOWS = WINDOWS_W'(16);  // EST_PERIOD / W

  // WORDS TO FIELDS
  function automatic cfg_t words_to_cfg(input words_t w, input logic [RECIP_W-1:0] recip);
    cfg_t c;
    c.mode       = w[W_MODE][NUM_MODES-1:0];
    c.bucket_len = w[W_WINDOW][8:0];
    c.est_period = w[W_EST_PERIOD][19:0];
    c.est_recip  = recip;
    c.tfaw       = w[W_TIMING][7:0];
    c.trrd_s     = w[W_TIMING][15:8];
    c.trrd_l     = w[W_TIMING][23:16];
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        c.rank_act_limit[s][r] = w[W_RANK_ACT_LIMIT0+s*RANK_SLOTS+r][15:0];
      end
      c.subch_act_limit[s] = w[W_SUBCH_ACT_LIMIT0+s][15:0];
      c.rd_rate[s]         = w[W_RD_CAP0+s][9:0];
      c.rd_depth[s]        = w[W_RD_CAP0+s][25:16];
      c.wr_rate[s]         = w[W_WR_CAP0+s][9:0];
      c.wr_depth[s]        = w[W_WR_CAP0+s][25:16];
    end
    c.chan_act_limit = w[W_CHAN_ACT_LIMIT][15:0];
    c.min_share      = w[W_MIN_SHARE][15:0];
    c.ramp_act       = w[W_RAMP][15:0];
    c.ramp_rate      = w[W_RAMP][25:16];
    c.emer_filter    = w[W_EMER_CFG][1:0];
    c.emer_act_limit = w[W_EMER_ACT_LIMIT][15:0];
    c.emer_rd_rate   = w[W_EMER_COL_RATE][9:0];
    c.emer_wr_rate   = w[W_EMER_COL_RATE][25:16];
    c.starve_bound   = w[W_STARVE_BOUND][15:0];
    c.trefi          = w[W_REF_CFG0][15:0];
    c.postpone_limit = w[W_REF_CFG0][19:16];
    c.pullin_limit   = w[W_REF_CFG0][23:20];
    c.pullin_timeout = w[W_REF_CFG1][15:0];
    c.raaimt         = w[W_RAA_CFG0][8:0];
    c.raammt         = w[W_RAA_CFG0][24:16];
    c.raa_ref_dec    = w[W_RAA_CFG1][8:0];
    c.temp_high      = w[W_TEMP_HIGH][15:0];
    for (int unsigned k = 0; k < THERM_STEPS; k++) begin
      c.therm_up[k]        = w[W_THERM_UP0+k][15:0];
      c.therm_act_limit[k] = w[W_THERM_ACT_LIMIT0+k][15:0];
      c.therm_rd_rate[k]   = w[W_THERM_COL_RATE0+k][9:0];
      c.therm_wr_rate[k]   = w[W_THERM_COL_RATE0+k][25:16];
    end
    c.therm_hyst      = w[W_THERM_CFG][15:0];
    c.therm_safe_step = w[W_THERM_CFG][18:16];
    c.pwr_limit       = w[W_PWR_LIMIT][15:0];
    c.kp              = w[W_PI_GAIN][15:0];
    c.ki              = w[W_PI_GAIN][31:16];
    c.setpoint_step   = w[W_PI_CFG][15:0];
    c.safe_budget     = w[W_PI_CFG][31:16];
    c.budget_min      = w[W_PI_LIMITS][15:0];
    c.budget_max      = w[W_PI_LIMITS][31:16];
    c.pt_status_mask  = w[W_PT_STATUS_MASK][15:0];
    c.pt_min          = w[W_PT_RANGE][15:0];
    c.pt_max          = w[W_PT_RANGE][31:16];
    c.pt_slew         = w[W_PT_SLEW][15:0];
    c.pt_stale        = w[W_PT_TIMING][15:0];
    c.pt_stuck        = w[W_PT_TIMING][23:16];
    c.pt_bad_run      = w[W_PT_RUNS][7:0];
    c.pt_good_run     = w[W_PT_RUNS][15:8];
    c.tt_status_mask  = w[W_TT_STATUS_MASK][15:0];
    c.tt_min          = w[W_TT_RANGE][15:0];
    c.tt_max          = w[W_TT_RANGE][31:16];
    c.tt_slew         = w[W_TT_SLEW][15:0];
    c.tt_stale        = w[W_TT_TIMING][15:0];
    c.tt_stuck        = w[W_TT_TIMING][23:16];
    c.tt_bad_run      = w[W_TT_RUNS][7:0];
    c.tt_good_run     = w[W_TT_RUNS][15:8];
    c.ew_act          = w[W_EW_CMD0][15:0];
    c.ew_rd           = w[W_EW_CMD0][31:16];
    c.ew_wr           = w[W_EW_CMD1][15:0];
    c.ew_ref_ab       = w[W_EW_REF][15:0];
    c.ew_ref_sb       = w[W_EW_REF][31:16];
    c.bg_active       = w[W_EW_BG0][15:0];
    c.bg_pd           = w[W_EW_BG0][31:16];
    c.bg_sr           = w[W_EW_BG1][15:0];
    c.pd_idle         = w[W_PD_IDLE][15:0];
    c.credit_depth    = w[W_CREDIT_CFG][19:0];
    c.budget_step     = w[W_CREDIT_CFG][31:20];
    c.pool_enable     = w[W_POOL_CTRL][0];
    c.pool_master     = w[W_POOL_CTRL][1];
    c.pool_step       = w[W_POOL_STEP][12:0];
    c.pool_margin     = w[W_POOL_STEP][31:16];
    c.pool_floor      = w[W_POOL_BOUNDS][15:0];
    c.pool_max_borrow = w[W_POOL_BOUNDS][28:16];
    c.pool_lease      = w[W_POOL_LEASE][19:0];
    c.pool_round      = w[W_POOL_ROUND][15:0];
    for (int unsigned k = 0; k < NUM_REQ_CLASSES; k++) begin
      c.tenant_map[k] = '0;
      if (MAP_BITS > 0) begin
        c.tenant_map[k] = w[W_TENANT_MAP0+k/CLASSES_PER_WORD]
                           [(k%CLASSES_PER_WORD)*MAP_FIELD_W+:TENANT_W];
      end
    end
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      c.tenant_act_limit[t] = w[W_TENANT_ACT_LIMIT0+t][15:0];
    end
    c.rh_hot            = w[W_RH_HOT][8:0];
    c.rh_gap            = w[W_RH_GAP][15:0];
    c.rh_burst          = w[W_RH_BURST][7:0];
    c.tenant_int_enable = '0;
    return c;
  endfunction

  // FIELDS TO WORDS
  // Undefined bits come out as 0, so this also masks a written word. EST_RECIP has no shadow word.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic words_t cfg_to_words(input cfg_t c);
    words_t w;
    w                        = '0;
    w[W_MODE][NUM_MODES-1:0] = c.mode;
    w[W_WINDOW][8:0]         = c.bucket_len;
    w[W_EST_PERIOD][19:0]    = c.est_period;
    w[W_TIMING][7:0]         = c.tfaw;
    w[W_TIMING][15:8]        = c.trrd_s;
    w[W_TIMING][23:16]       = c.trrd_l;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        w[W_RANK_ACT_LIMIT0+s*RANK_SLOTS+r][15:0] = c.rank_act_limit[s][r];
      end
      w[W_SUBCH_ACT_LIMIT0+s][15:0] = c.subch_act_limit[s];
      w[W_RD_CAP0+s][9:0]           = c.rd_rate[s];
      w[W_RD_CAP0+s][25:16]         = c.rd_depth[s];
      w[W_WR_CAP0+s][9:0]           = c.wr_rate[s];
      w[W_WR_CAP0+s][25:16]         = c.wr_depth[s];
    end
    w[W_CHAN_ACT_LIMIT][15:0] = c.chan_act_limit;
    w[W_MIN_SHARE][15:0]      = c.min_share;
    w[W_RAMP][15:0]           = c.ramp_act;
    w[W_RAMP][25:16]          = c.ramp_rate;
    w[W_EMER_CFG][1:0]        = c.emer_filter;
    w[W_EMER_ACT_LIMIT][15:0] = c.emer_act_limit;
    w[W_EMER_COL_RATE][9:0]   = c.emer_rd_rate;
    w[W_EMER_COL_RATE][25:16] = c.emer_wr_rate;
    w[W_STARVE_BOUND][15:0]   = c.starve_bound;
    w[W_REF_CFG0][15:0]       = c.trefi;
    w[W_REF_CFG0][19:16]      = c.postpone_limit;
    w[W_REF_CFG0][23:20]      = c.pullin_limit;
    w[W_REF_CFG1][15:0]       = c.pullin_timeout;
    w[W_RAA_CFG0][8:0]        = c.raaimt;
    w[W_RAA_CFG0][24:16]      = c.raammt;
    w[W_RAA_CFG1][8:0]        = c.raa_ref_dec;
    w[W_TEMP_HIGH][15:0]      = c.temp_high;
    for (int unsigned k = 0; k < THERM_STEPS; k++) begin
      w[W_THERM_UP0+k][15:0]        = c.therm_up[k];
      w[W_THERM_ACT_LIMIT0+k][15:0] = c.therm_act_limit[k];
      w[W_THERM_COL_RATE0+k][9:0]   = c.therm_rd_rate[k];
      w[W_THERM_COL_RATE0+k][25:16] = c.therm_wr_rate[k];
    end
    w[W_THERM_CFG][15:0]      = c.therm_hyst;
    w[W_THERM_CFG][18:16]     = c.therm_safe_step;
    w[W_PWR_LIMIT][15:0]      = c.pwr_limit;
    w[W_PI_GAIN][15:0]        = c.kp;
    w[W_PI_GAIN][31:16]       = c.ki;
    w[W_PI_CFG][15:0]         = c.setpoint_step;
    w[W_PI_CFG][31:16]        = c.safe_budget;
    w[W_PI_LIMITS][15:0]      = c.budget_min;
    w[W_PI_LIMITS][31:16]     = c.budget_max;
    w[W_PT_STATUS_MASK][15:0] = c.pt_status_mask;
    w[W_PT_RANGE][15:0]       = c.pt_min;
    w[W_PT_RANGE][31:16]      = c.pt_max;
    w[W_PT_SLEW][15:0]        = c.pt_slew;
    w[W_PT_TIMING][15:0]      = c.pt_stale;
    w[W_PT_TIMING][23:16]     = c.pt_stuck;
    w[W_PT_RUNS][7:0]         = c.pt_bad_run;
    w[W_PT_RUNS][15:8]        = c.pt_good_run;
    w[W_TT_STATUS_MASK][15:0] = c.tt_status_mask;
    w[W_TT_RANGE][15:0]       = c.tt_min;
    w[W_TT_RANGE][31:16]      = c.tt_max;
    w[W_TT_SLEW][15:0]        = c.tt_slew;
    w[W_TT_TIMING][15:0]      = c.tt_stale;
    w[W_TT_TIMING][23:16]     = c.tt_stuck;
    w[W_TT_RUNS][7:0]         = c.tt_bad_run;
    w[W_TT_RUNS][15:8]        = c.tt_good_run;
    w[W_EW_CMD0][15:0]        = c.ew_act;
    w[W_EW_CMD0][31:16]       = c.ew_rd;
    w[W_EW_CMD1][15:0]        = c.ew_wr;
    w[W_EW_REF][15:0]         = c.ew_ref_ab;
    w[W_EW_REF][31:16]        = c.ew_ref_sb;
    w[W_EW_BG0][15:0]         = c.bg_active;
    w[W_EW_BG0][31:16]        = c.bg_pd;
    w[W_EW_BG1][15:0]         = c.bg_sr;
    w[W_PD_IDLE][15:0]        = c.pd_idle;
    w[W_CREDIT_CFG][19:0]     = c.credit_depth;
    w[W_CREDIT_CFG][31:20]    = c.budget_step;
    w[W_POOL_CTRL][0]         = c.pool_enable;
    w[W_POOL_CTRL][1]         = c.pool_master;
    w[W_POOL_STEP][12:0]      = c.pool_step;
    w[W_POOL_STEP][31:16]     = c.pool_margin;
    w[W_POOL_BOUNDS][15:0]    = c.pool_floor;
    w[W_POOL_BOUNDS][28:16]   = c.pool_max_borrow;
    w[W_POOL_LEASE][19:0]     = c.pool_lease;
    w[W_POOL_ROUND][15:0]     = c.pool_round;
    for (int unsigned k = 0; k < NUM_REQ_CLASSES; k++) begin
      if (MAP_BITS > 0) begin
        w[W_TENANT_MAP0+k/CLASSES_PER_WORD][(k%CLASSES_PER_WORD)*MAP_FIELD_W+:TENANT_W] =
            c.tenant_map[k];
      end
    end
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      w[W_TENANT_ACT_LIMIT0+t][15:0] = c.tenant_act_limit[t];
    end
    w[W_RH_HOT][8:0]    = c.rh_hot;
    w[W_RH_GAP][15:0]   = c.rh_gap;
    w[W_RH_BURST][7:0]  = c.rh_burst;
    return w;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam cfg_t CFG_RESET = words_to_cfg(RESET_WORDS, RESET_RECIP);

endpackage
