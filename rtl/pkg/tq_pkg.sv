// Shared sizes, command classes, register map and unit-to-unit records.
package tq_pkg;

  // SIZES
  localparam int unsigned NUM_SUBCH = 2;
  localparam int unsigned NUM_CAND = 4;
  localparam int unsigned NUM_PASS = 2;
  // The layout runs at reduced sizes, set by these defines (syn/config.mk).
`ifndef TQ_RANKS_PER_SUBCH
`define TQ_RANKS_PER_SUBCH 4
`endif
`ifndef TQ_BANK_GROUPS
`define TQ_BANK_GROUPS 8
`endif
  localparam int unsigned NUM_RANKS = `TQ_RANKS_PER_SUBCH;  // per subchannel
  localparam int unsigned NUM_DIMMS = 2;
  localparam int unsigned RANKS_PER_DIMM = NUM_RANKS / NUM_DIMMS;
  localparam int unsigned NUM_BG = `TQ_BANK_GROUPS;
  localparam int unsigned BANKS_PER_BG = 4;
  localparam int unsigned NUM_BANKS = NUM_BG * BANKS_PER_BG;  // per rank
  localparam int unsigned NUM_SLOTS = 8;  // DRAM clocks per controller cycle
  localparam int unsigned NUM_BUCKETS = 16;
  localparam int unsigned LATENCY = 3;  // offer to response and PHY, in cycles
  localparam int unsigned NUM_REQ_CLASSES = 16;
  localparam int unsigned MAX_TENANTS = 8;  // tenants in the register map
`ifndef TQ_TENANTS
`define TQ_TENANTS 8
`endif
  localparam int unsigned NUM_TENANTS = `TQ_TENANTS;  // tenants built, at most MAX_TENANTS

  localparam int unsigned CA_W = 14;
  localparam int unsigned RANK_W = $clog2(NUM_RANKS);
  localparam int unsigned BG_W = $clog2(NUM_BG);
  localparam int unsigned BA_W = $clog2(BANKS_PER_BG);
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned CAND_W = $clog2(NUM_CAND);
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned DIST_W = 8;  // saturating DRAM-clock distances
  localparam int unsigned FIRST_SLOT_W = SLOT_W + 1;  // 0..8, 8 means not this cycle
  localparam int unsigned ALLOW_W = 2;  // 0..NUM_PASS commands of one kind this cycle
  localparam int unsigned REQ_CLASS_W = $clog2(NUM_REQ_CLASSES);
  localparam int unsigned TENANT_W = (NUM_TENANTS > 1) ? $clog2(NUM_TENANTS) : 1;
  localparam int unsigned HEAD_W = 3;  // channel-wide headroom clamped to 0..2 x NUM_PASS
  localparam int unsigned RH_GAP_W = 16;  // cycles per hot-activate token
  localparam int unsigned RH_BURST_W = 8;
  localparam int unsigned RH_TOKEN_W = RH_BURST_W + 2;  // signed, -RH_BURST..RH_BURST

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // Per-subchannel and per-rank flat indices
  localparam int unsigned NUM_RANKS_TOTAL = NUM_SUBCH * NUM_RANKS;

  // CONFIGURATION FIELD WIDTHS
  localparam int unsigned BUCKET_LEN_W = 9;  // 4..256 cycles
  localparam int unsigned WINDOW_LEN_W = 13;  // 64..4096 cycles
  localparam int unsigned PERIOD_W = 20;
  localparam int unsigned RECIP_W = 32;
  localparam int unsigned ACT_LIMIT_W = 16;
  localparam int unsigned TENANT_SUM_W = 15;  // four activates a cycle over 16 buckets of 256
  localparam int unsigned RATE_W = 10;  // tokens per cycle, 2 integer and 8 fraction bits
  localparam int unsigned DEPTH_W = 10;
  localparam int unsigned BOUND_W = 16;
  localparam int unsigned TREFI_W = 16;
  localparam int unsigned REF_LIMIT_W = 4;
  localparam int unsigned RAA_W = 9;
  localparam int unsigned TEMP_W = 16;
  localparam int unsigned MW_W = 16;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned THERM_STEPS = 4;  // steps 1..4 above step 0
  localparam int unsigned POOL_W = 13;  // token amounts and borrowed budget, mW
  localparam int unsigned LENT_W = 16;  // lent budget, mW
  localparam int unsigned ELIMIT_W = 18;  // signed effective limit, mW
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned LEASE_W = 20;
  localparam int unsigned ROUND_W = 16;
  localparam int unsigned IDLE_W = 21;  // holds LEASE + 2 x ROUND
  localparam int unsigned STEP_W = 3;
  localparam int unsigned RUN_W = 8;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned CNT_W = 32;

  // ENERGY CREDIT
  localparam int unsigned EFRAC_W = 4;  // fraction bits of the credit and its refill, 1/16 pJ
  localparam int unsigned EDEPTH_W = 20;  // credit depth in pJ
  localparam int unsigned EREFILL_W = 22;  // refill per cycle, up to 262,143 pJ
  localparam int unsigned ECREDIT_W = 28;  // signed credit
  localparam int unsigned EHELD_W = 4;  // throttle leave-outs of one cycle, 0..8
  localparam int unsigned BSTEP_W = 12;  // budget ramp step in mW per bucket

  localparam logic [RATE_W-1:0] RATE_FULL = RATE_W'(2 * 256);  // two per cycle

  // COMMAND CLASSES
  typedef enum logic [3:0] {
    CLS_NONE    = 4'd0,
    CLS_ACT     = 4'd1,
    CLS_RD      = 4'd2,
    CLS_WR      = 4'd3,
    CLS_PRE_PB  = 4'd4,
    CLS_PRE_SB  = 4'd5,
    CLS_PRE_AB  = 4'd6,
    CLS_REF_AB  = 4'd7,
    CLS_REF_SB  = 4'd8,
    CLS_RFM_AB  = 4'd9,
    CLS_RFM_SB  = 4'd10,
    CLS_MODE    = 4'd11,  // MRW, MRR, MPC, VrefCA, VrefCS
    CLS_PDE     = 4'd12,
    CLS_SRE     = 4'd13,
    CLS_EXIT    = 4'd14,  // NOP encoding, used for power-down and self-refresh exit
    CLS_UNKNOWN = 4'd15
  } cmd_class_e;

  // Throttled kinds, used to index counters and permits
  typedef enum logic [1:0] {
    KIND_ACT = 2'd0,
    KIND_RD = 2'd1,
    KIND_WR = 2'd2,
    KIND_OTHER = 2'd3
  } cmd_kind_e;

  localparam int unsigned NUM_KINDS = 3;

  // Outcome of one candidate in the gate
  typedef enum logic [3:0] {
    OUT_NONE        = 4'd0,  // no candidate
    OUT_PASS        = 4'd1,
    OUT_PASS_FORCED = 4'd2,  // passed by the starvation guard over a throttle
    OUT_HELD        = 4'd3,  // bank scope held by an earlier leave-out
    OUT_ORDER       = 4'd4,  // earlier overlapping candidate of this offer left out
    OUT_WIDTH       = 4'd5,  // two already passed
    OUT_TIMING      = 4'd6,  // tFAW, tRRD or a same-rank activate this cycle
    OUT_RAA         = 4'd7,  // bank at RAAMMT
    OUT_THROTTLE    = 4'd8,  // a throttle permit was missing
    OUT_RESET       = 4'd9   // offered while the block was in reset or in the first offers after it
  } outcome_e;

  // DDR5 CA FIELDS (first word unless noted)
  localparam int unsigned CA_BA_LSB = 6;
  localparam int unsigned CA_BG_LSB = 8;
  localparam int unsigned CA_REF_NOT_RFM = 9;  // 1 for REF, 0 for RFM
  localparam int unsigned CA_SAME_BANK = 10;  // 1 for same-bank REF, RFM and PRE
  localparam int unsigned CA_SRE_NOT_PDE = 9;  // 1 for SRE, 0 for PDE

  // DECODED CANDIDATE (stage C1)
  typedef struct packed {
    logic                 valid;
    cmd_class_e           cls;
    logic [RANK_W-1:0]    rank;
    logic [BG_W-1:0]      bg;
    logic [BA_W-1:0]      ba;
    logic [NUM_BANKS-1:0] scope;      // banks of the rank that the command touches
    logic [SLOT_W-1:0]    slot;
    logic                 two_cycle;
    logic [CA_W-1:0]      ca0;
    logic [CA_W-1:0]      ca1;
    logic [STAMP_W-1:0]   stamp;      // DRAM-clock time of the offer
    logic [TENANT_W-1:0]  tenant;     // tenant of the request class, from the active map
  } cand_t;

  // ISSUE BUS LANE (stage C2)
  typedef struct packed {
    logic              valid;
    cmd_class_e        cls;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
    logic [SLOT_W-1:0] slot;
    logic              exempt;  // passed without any throttle check
    logic              forced;  // passed by the starvation guard
    logic [CAND_W-1:0] index;   // candidate position in the offer
    logic [TENANT_W-1:0] tenant;
  } issue_t;

  typedef enum logic [1:0] {
    SRC_TELEM = 2'd0,
    SRC_EST   = 2'd1,
    SRC_NONE  = 2'd2
  } pwr_src_e;

  // Telemetry rejection reasons, also counter indices
  typedef enum logic [2:0] {
    REJ_STATUS = 3'd0,
    REJ_RANGE  = 3'd1,
    REJ_SLEW   = 3'd2,  // clamped, not dropped
    REJ_STUCK  = 3'd3,
    REJ_STALE  = 3'd4
  } reject_e;

  localparam int unsigned NUM_REJECT = 5;

  // ACTIVE CONFIGURATION
  localparam int unsigned NUM_MODES = 6;

  typedef struct packed {
    logic [NUM_MODES-1:0] mode;  // MODE_* bits
    logic [BUCKET_LEN_W-1:0] bucket_len;
    logic [PERIOD_W-1:0] est_period;
    logic [RECIP_W-1:0] est_recip;
    logic [DIST_W-1:0] tfaw;
    logic [DIST_W-1:0] trrd_s;
    logic [DIST_W-1:0] trrd_l;
    logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][ACT_LIMIT_W-1:0] rank_act_limit;
    logic [NUM_SUBCH-1:0][ACT_LIMIT_W-1:0] subch_act_limit;
    logic [ACT_LIMIT_W-1:0] chan_act_limit;
    logic [ACT_LIMIT_W-1:0] min_share;
    logic [NUM_SUBCH-1:0][RATE_W-1:0] rd_rate;
    logic [NUM_SUBCH-1:0][DEPTH_W-1:0] rd_depth;
    logic [NUM_SUBCH-1:0][RATE_W-1:0] wr_rate;
    logic [NUM_SUBCH-1:0][DEPTH_W-1:0] wr_depth;
    logic [ACT_LIMIT_W-1:0] ramp_act;
    logic [RATE_W-1:0] ramp_rate;
    logic [1:0] emer_filter;  // filter length minus one
    logic [ACT_LIMIT_W-1:0] emer_act_limit;
    logic [RATE_W-1:0] emer_rd_rate;
    logic [RATE_W-1:0] emer_wr_rate;
    logic [BOUND_W-1:0] starve_bound;
    logic [TREFI_W-1:0] trefi;
    logic [REF_LIMIT_W-1:0] postpone_limit;
    logic [REF_LIMIT_W-1:0] pullin_limit;
    logic [TIMEOUT_W-1:0] pullin_timeout;
    logic [RAA_W-1:0] raaimt;
    logic [RAA_W-1:0] raammt;
    logic [RAA_W-1:0] raa_ref_dec;
    logic [TEMP_W-1:0] temp_high;
    logic [THERM_STEPS-1:0][TEMP_W-1:0] therm_up;
    logic [TEMP_W-1:0] therm_hyst;
    logic [STEP_W-1:0] therm_safe_step;
    logic [THERM_STEPS-1:0][ACT_LIMIT_W-1:0] therm_act_limit;
    logic [THERM_STEPS-1:0][RATE_W-1:0] therm_rd_rate;
    logic [THERM_STEPS-1:0][RATE_W-1:0] therm_wr_rate;
    logic [MW_W-1:0] pwr_limit;
    logic [GAIN_W-1:0] kp;
    logic [GAIN_W-1:0] ki;
    logic [MW_W-1:0] setpoint_step;
    logic [MW_W-1:0] safe_budget;
    logic [MW_W-1:0] budget_min;
    logic [MW_W-1:0] budget_max;
    logic [EDEPTH_W-1:0] credit_depth;
    logic [BSTEP_W-1:0] budget_step;
    logic [15:0] pt_status_mask;
    logic [MW_W-1:0] pt_min;
    logic [MW_W-1:0] pt_max;
    logic [MW_W-1:0] pt_slew;
    logic [TIMEOUT_W-1:0] pt_stale;
    logic [RUN_W-1:0] pt_stuck;
    logic [RUN_W-1:0] pt_bad_run;
    logic [RUN_W-1:0] pt_good_run;
    logic [15:0] tt_status_mask;
    logic [TEMP_W-1:0] tt_min;
    logic [TEMP_W-1:0] tt_max;
    logic [TEMP_W-1:0] tt_slew;
    logic [TIMEOUT_W-1:0] tt_stale;
    logic [RUN_W-1:0] tt_stuck;
    logic [RUN_W-1:0] tt_bad_run;
    logic [RUN_W-1:0] tt_good_run;
    logic [WEIGHT_W-1:0] ew_act;
    logic [WEIGHT_W-1:0] ew_rd;
    logic [WEIGHT_W-1:0] ew_wr;
    logic [WEIGHT_W-1:0] ew_ref_ab;
    logic [WEIGHT_W-1:0] ew_ref_sb;
    logic [WEIGHT_W-1:0] bg_active;
    logic [WEIGHT_W-1:0] bg_pd;
    logic [WEIGHT_W-1:0] bg_sr;
    logic [TIMEOUT_W-1:0] pd_idle;
    logic pool_enable;
    logic pool_master;
    logic [POOL_W-1:0] pool_step;
    logic [MW_W-1:0] pool_margin;
    logic [MW_W-1:0] pool_floor;
    logic [POOL_W-1:0] pool_max_borrow;
    logic [LEASE_W-1:0] pool_lease;
    logic [ROUND_W-1:0] pool_round;
    logic [NUM_REQ_CLASSES-1:0][TENANT_W-1:0] tenant_map;
    logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] tenant_act_limit;
    logic [RAA_W-1:0] rh_hot;
    logic [RH_GAP_W-1:0] rh_gap;
    logic [RH_BURST_W-1:0] rh_burst;
    // TENANT_INT_ENABLE is not shadowed: it follows every register write and no commit
    logic [NUM_TENANTS-1:0] tenant_int_enable;
  } cfg_t;

  // POOL RING FLIT
  localparam int unsigned FLIT_W = 32;
  localparam int unsigned FLIT_TYPE_W = 2;
  localparam logic [FLIT_TYPE_W-1:0] FLIT_TOKEN = 2'b01;
  localparam logic [POOL_W-1:0] POOL_MAX = '1;  // 8191 mW

  typedef struct packed {
    logic [FLIT_TYPE_W-1:0] kind;
    logic [EPOCH_W-1:0] epoch;
    logic [POOL_W-1:0] free;
    logic [POOL_W-1:0] recall;
  } token_t;

  // Pool events for the statistics unit, one-cycle pulses
  typedef struct packed {
    logic token;
    logic dropped;
    logic unknown;
    logic lend;
    logic borrow;
    logic recall;
    logic expiry;
    logic issue;
    logic [POOL_W-1:0] expiry_borrowed;
    logic [EPOCH_W-1:0] issue_epoch;
  } pool_event_t;

  // Pool readouts
  typedef struct packed {
    logic [POOL_W-1:0] borrowed;
    logic [LENT_W-1:0] lent;
    logic [POOL_W-1:0] claim;
    logic signed [ELIMIT_W-1:0] limit;
    logic [EPOCH_W-1:0] epoch;
    logic rejoin;
    logic drain;
  } pool_state_t;

  localparam int unsigned MODE_BUDGET = 0;
  localparam int unsigned MODE_BWCAP = 1;
  localparam int unsigned MODE_PWRCAP = 2;
  localparam int unsigned MODE_THERMAL = 3;
  localparam int unsigned MODE_TENANT = 4;
  localparam int unsigned MODE_RH_STEER = 5;

  // REGISTER MAP (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CLAMP_FLAGS0 = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_CLAMP_FLAGS1 = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CLAMP_COUNT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_EST_RECIP = 12'h020;  // computed by the sanitizer
  localparam logic [APB_ADDR_W-1:0] REG_TENANT_INT_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CLAMP_FLAGS2 = 12'h028;

  localparam logic [31:0] ID_VALUE = 32'h5451_0100;

  // Shadow registers; each active copy is read-only at the same offset plus ACTIVE_OFFSET
  localparam logic [APB_ADDR_W-1:0] ACTIVE_OFFSET = 12'h400;
  localparam logic [APB_ADDR_W-1:0] SHADOW_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] SHADOW_LAST = 12'h244;

  localparam logic [APB_ADDR_W-1:0] REG_MODE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_WINDOW = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_EST_PERIOD = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_RANK_ACT_LIMIT0 = 12'h110;  // 8 registers, index subch*4+rank
  localparam logic [APB_ADDR_W-1:0] REG_SUBCH_ACT_LIMIT0 = 12'h130;  // 2 registers
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_ACT_LIMIT = 12'h138;
  localparam logic [APB_ADDR_W-1:0] REG_MIN_SHARE = 12'h13C;
  localparam logic [APB_ADDR_W-1:0] REG_RD_CAP0 = 12'h140;  // 2 registers, rate and depth
  localparam logic [APB_ADDR_W-1:0] REG_WR_CAP0 = 12'h148;  // 2 registers
  localparam logic [APB_ADDR_W-1:0] REG_RAMP = 12'h150;
  localparam logic [APB_ADDR_W-1:0] REG_EMER_CFG = 12'h154;
  localparam logic [APB_ADDR_W-1:0] REG_EMER_ACT_LIMIT = 12'h158;
  localparam logic [APB_ADDR_W-1:0] REG_EMER_COL_RATE = 12'h15C;
  localparam logic [APB_ADDR_W-1:0] REG_STARVE_BOUND = 12'h160;
  localparam logic [APB_ADDR_W-1:0] REG_REF_CFG0 = 12'h164;
  localparam logic [APB_ADDR_W-1:0] REG_REF_CFG1 = 12'h168;
  localparam logic [APB_ADDR_W-1:0] REG_RAA_CFG0 = 12'h16C;
  localparam logic [APB_ADDR_W-1:0] REG_RAA_CFG1 = 12'h170;
  localparam logic [APB_ADDR_W-1:0] REG_TEMP_HIGH = 12'h174;
  localparam logic [APB_ADDR_W-1:0] REG_THERM_UP0 = 12'h178;  // 4 registers
  localparam logic [APB_ADDR_W-1:0] REG_THERM_CFG = 12'h188;
  localparam logic [APB_ADDR_W-1:0] REG_THERM_ACT_LIMIT0 = 12'h18C;  // 4 registers
  localparam logic [APB_ADDR_W-1:0] REG_THERM_COL_RATE0 = 12'h19C;  // 4 registers
  localparam logic [APB_ADDR_W-1:0] REG_PWR_LIMIT = 12'h1AC;
  localparam logic [APB_ADDR_W-1:0] REG_PI_GAIN = 12'h1B0;
  localparam logic [APB_ADDR_W-1:0] REG_PI_CFG = 12'h1B4;
  localparam logic [APB_ADDR_W-1:0] REG_PI_LIMITS = 12'h1B8;
  localparam logic [APB_ADDR_W-1:0] REG_PT_STATUS_MASK = 12'h1BC;
  localparam logic [APB_ADDR_W-1:0] REG_PT_RANGE = 12'h1C0;
  localparam logic [APB_ADDR_W-1:0] REG_PT_SLEW = 12'h1C4;
  localparam logic [APB_ADDR_W-1:0] REG_PT_TIMING = 12'h1C8;
  localparam logic [APB_ADDR_W-1:0] REG_PT_RUNS = 12'h1CC;
  localparam logic [APB_ADDR_W-1:0] REG_TT_STATUS_MASK = 12'h1D0;
  localparam logic [APB_ADDR_W-1:0] REG_TT_RANGE = 12'h1D4;
  localparam logic [APB_ADDR_W-1:0] REG_TT_SLEW = 12'h1D8;
  localparam logic [APB_ADDR_W-1:0] REG_TT_TIMING = 12'h1DC;
  localparam logic [APB_ADDR_W-1:0] REG_TT_RUNS = 12'h1E0;
  localparam logic [APB_ADDR_W-1:0] REG_EW_CMD0 = 12'h1E4;
  localparam logic [APB_ADDR_W-1:0] REG_EW_CMD1 = 12'h1E8;
  localparam logic [APB_ADDR_W-1:0] REG_EW_REF = 12'h1EC;
  localparam logic [APB_ADDR_W-1:0] REG_EW_BG0 = 12'h1F0;
  localparam logic [APB_ADDR_W-1:0] REG_EW_BG1 = 12'h1F4;
  localparam logic [APB_ADDR_W-1:0] REG_PD_IDLE = 12'h1F8;
  localparam logic [APB_ADDR_W-1:0] REG_CREDIT_CFG = 12'h1FC;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_CTRL = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_STEP = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_BOUNDS = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_LEASE = 12'h20C;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_ROUND = 12'h210;
  localparam logic [APB_ADDR_W-1:0] REG_TENANT_MAP0 = 12'h214;  // 2 registers, classes 0..7, 8..15
  localparam logic [APB_ADDR_W-1:0] REG_TENANT_ACT_LIMIT0 = 12'h21C;  // 8 registers, by tenant
  localparam logic [APB_ADDR_W-1:0] REG_RH_HOT = 12'h23C;
  localparam logic [APB_ADDR_W-1:0] REG_RH_GAP = 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_RH_BURST = 12'h244;

  // Statistics and readouts, served by tq_stats through the register bus
  localparam logic [APB_ADDR_W-1:0] STATS_BASE = 12'h800;
  localparam logic [APB_ADDR_W-1:0] STATS_LAST = 12'hCFC;

  localparam logic [APB_ADDR_W-1:0] REG_THROTTLED_CYCLES = 12'h800;
  localparam logic [APB_ADDR_W-1:0] REG_FORCED_PASSES = 12'h804;
  localparam logic [APB_ADDR_W-1:0] REG_UNRECOGNIZED = 12'h808;
  localparam logic [APB_ADDR_W-1:0] REG_FALLBACK_EVENTS = 12'h80C;
  localparam logic [APB_ADDR_W-1:0] REG_EMERGENCY_EVENTS = 12'h810;
  localparam logic [APB_ADDR_W-1:0] REG_WITHHELD0 = 12'h820;  // 24 registers, index kind*8+subch*4+rank
  localparam logic [APB_ADDR_W-1:0] REG_PT_REJECT0 = 12'h880;  // 5 registers, by reject_e
  localparam logic [APB_ADDR_W-1:0] REG_TT_REJECT0 = 12'h8A0;  // 5 registers, by reject_e
  localparam logic [APB_ADDR_W-1:0] REG_EST_POWER = 12'h8C0;
  localparam logic [APB_ADDR_W-1:0] REG_TELEM_POWER = 12'h8C4;
  localparam logic [APB_ADDR_W-1:0] REG_LOOP_BUDGET = 12'h8C8;
  localparam logic [APB_ADDR_W-1:0] REG_TEMP_FILT = 12'h8CC;
  localparam logic [APB_ADDR_W-1:0] REG_CREDIT_LEVEL = 12'h8D0;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_LOAN = 12'h8D4;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_LIMIT = 12'h8D8;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_STATUS = 12'h8DC;
  localparam logic [APB_ADDR_W-1:0] REG_POOL_TOKENS = 12'h8E0;  // 8 counters to 0x8FC
  localparam logic [APB_ADDR_W-1:0] REG_TENANT_WITHHELD0 = 12'h900;  // 8 counters, by tenant
  localparam logic [APB_ADDR_W-1:0] REG_TENANT_SUM0 = 12'h920;  // 8 readouts, by tenant
  localparam logic [APB_ADDR_W-1:0] REG_TENANT_AT_LIMIT = 12'h940;  // sticky flags, write 1 to clear
  localparam logic [APB_ADDR_W-1:0] REG_RH_WITHHELD0 = 12'h960;  // 8 counters, index subch*4+rank
  localparam logic [APB_ADDR_W-1:0] REG_RH_DROPPED = 12'h980;
  localparam logic [APB_ADDR_W-1:0] REG_RAA_LEFT_OUT0 = 12'h984;  // 2 counters, by subchannel
  localparam logic [APB_ADDR_W-1:0] REG_RH_HOT_BANKS0 = 12'h98C;  // 2 readouts, by subchannel
  localparam logic [APB_ADDR_W-1:0] REG_RH_STATUS = 12'h994;
  localparam logic [APB_ADDR_W-1:0] REG_RH_FORCE = 12'h998;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_STATUS = 12'hC00;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_INDEX = 12'hC04;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA_LO = 12'hC08;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA_HI = 12'hC0C;

  // Interrupt causes (INT_STATUS and INT_ENABLE bits)
  localparam int unsigned INT_CLAMP = 0;
  localparam int unsigned INT_COMMIT_DONE = 1;
  localparam int unsigned INT_FALLBACK = 2;
  localparam int unsigned INT_EMERGENCY = 3;
  localparam int unsigned INT_TELEM_REJECT = 4;
  localparam int unsigned INT_THERM_STEP = 5;
  localparam int unsigned INT_REF_URGENT = 6;
  localparam int unsigned INT_STARVE = 7;
  localparam int unsigned INT_COUNTER_WRAP = 8;
  localparam int unsigned INT_LOG_OVERFLOW = 9;
  localparam int unsigned INT_POOL_LEASE = 10;
  localparam int unsigned INT_POOL_REGEN = 11;
  localparam int unsigned INT_TENANT_LIMIT = 12;
  localparam int unsigned INT_RH_MMT = 13;
  localparam int unsigned NUM_INT = 14;

  // Sanitizer clamp flags (CLAMP_FLAGS0 bits 0..31, CLAMP_FLAGS1 bits 32..63, CLAMP_FLAGS2 64..66)
  localparam int unsigned CLF_BUCKET_LEN = 0;
  localparam int unsigned CLF_EST_PERIOD = 1;
  localparam int unsigned CLF_TRRD_S = 2;
  localparam int unsigned CLF_TRRD_L = 3;
  localparam int unsigned CLF_TFAW = 4;
  localparam int unsigned CLF_RANK_LIMIT0 = 5;  // 8 flags, 5..12
  localparam int unsigned CLF_SUBCH_LIMIT0 = 13;  // 2 flags
  localparam int unsigned CLF_CHAN_LIMIT = 15;
  localparam int unsigned CLF_MIN_SHARE = 16;
  localparam int unsigned CLF_RD_RATE0 = 17;  // 2 flags
  localparam int unsigned CLF_WR_RATE0 = 19;  // 2 flags
  localparam int unsigned CLF_DEPTH = 21;
  localparam int unsigned CLF_RAMP = 22;
  localparam int unsigned CLF_EMER_ACT = 23;
  localparam int unsigned CLF_EMER_RATE = 24;
  localparam int unsigned CLF_STARVE = 25;
  localparam int unsigned CLF_TREFI = 26;
  localparam int unsigned CLF_POSTPONE = 27;
  localparam int unsigned CLF_PULLIN = 28;
  localparam int unsigned CLF_PULLIN_TIMEOUT = 29;
  localparam int unsigned CLF_RAAIMT = 30;
  localparam int unsigned CLF_RAAMMT = 31;
  localparam int unsigned CLF_RAA_REF_DEC = 32;
  localparam int unsigned CLF_THERM_UP = 33;
  localparam int unsigned CLF_THERM_ACT = 34;
  localparam int unsigned CLF_THERM_RATE = 35;
  localparam int unsigned CLF_THERM_SAFE = 36;
  localparam int unsigned CLF_PWR_LIMIT = 37;
  localparam int unsigned CLF_SETPOINT_STEP = 38;
  localparam int unsigned CLF_BUDGET = 39;
  localparam int unsigned CLF_PT_RANGE = 40;
  localparam int unsigned CLF_PT_TIMING = 41;
  localparam int unsigned CLF_TT_RANGE = 42;
  localparam int unsigned CLF_TT_TIMING = 43;
  localparam int unsigned CLF_PD_IDLE = 44;
  localparam int unsigned CLF_SHARE_SUBCH = 45;
  localparam int unsigned CLF_SHARE_CHAN = 46;
  localparam int unsigned CLF_STARVE_CAP = 47;
  localparam int unsigned CLF_CREDIT_DEPTH = 48;
  localparam int unsigned CLF_BUDGET_STEP = 49;
  localparam int unsigned CLF_POOL_STEP = 50;
  localparam int unsigned CLF_POOL_FLOOR = 51;
  localparam int unsigned CLF_POOL_MAX_BORROW = 52;
  localparam int unsigned CLF_POOL_ROUND = 53;
  localparam int unsigned CLF_POOL_LEASE = 54;
  localparam int unsigned CLF_TENANT_LIMIT0 = 55;  // 8 flags, 55..62
  localparam int unsigned CLF_RH_HOT = 63;
  localparam int unsigned CLF_RH_GAP = 64;
  localparam int unsigned CLF_RH_BURST = 65;
  localparam int unsigned CLF_RH_HOT_MMT = 66;
  localparam int unsigned NUM_CLAMP_FLAGS = 67;

  // ENERGY WEIGHTS
  // One select for every unit that charges or counts command energy
  function automatic logic [WEIGHT_W-1:0] command_weight(
      input cmd_class_e cls, input logic [WEIGHT_W-1:0] ew_act, input logic [WEIGHT_W-1:0] ew_rd,
      input logic [WEIGHT_W-1:0] ew_wr, input logic [WEIGHT_W-1:0] ew_ref_ab,
      input logic [WEIGHT_W-1:0] ew_ref_sb);
    case (cls)
      CLS_ACT:    return ew_act;
      CLS_RD:     return ew_rd;
      CLS_WR:     return ew_wr;
      CLS_REF_AB: return ew_ref_ab;
      CLS_REF_SB: return ew_ref_sb;
      default:    return '0;
    endcase
  endfunction

  // Largest weight of the throttled kinds
  function automatic logic [WEIGHT_W-1:0] heaviest_weight(input logic [WEIGHT_W-1:0] ew_act,
                                                          input logic [WEIGHT_W-1:0] ew_rd,
                                                          input logic [WEIGHT_W-1:0] ew_wr);
    logic [WEIGHT_W-1:0] heaviest;
    heaviest = ew_act;
    if (ew_rd > heaviest) heaviest = ew_rd;
    if (ew_wr > heaviest) heaviest = ew_wr;
    return heaviest;
  endfunction

  // CHANNEL-WIDE HEADROOM SPLIT
  // The subchannel without priority gets its demand, or nothing while the priority subchannel's
  // demand alone reaches the headroom. The priority subchannel gets what is left, up to two, so
  // the permits never add up to more than the headroom.
  function automatic logic [NUM_SUBCH-1:0][ALLOW_W-1:0] split_allow(
      input logic [HEAD_W-1:0] head, input logic [NUM_SUBCH-1:0][ALLOW_W-1:0] demand,
      input logic priority_subch);
    logic [NUM_SUBCH-1:0][ALLOW_W-1:0] allow;
    logic [HEAD_W-1:0] other;
    logic [HEAD_W-1:0] rest;
    if (HEAD_W'(demand[0]) + HEAD_W'(demand[1]) <= head) other = HEAD_W'(demand[!priority_subch]);
    else if (HEAD_W'(demand[priority_subch]) >= head) other = '0;
    else other = head - HEAD_W'(demand[priority_subch]);
    rest = head - other;
    allow[!priority_subch] = other[ALLOW_W-1:0];
    allow[priority_subch] = (rest >= HEAD_W'(NUM_PASS)) ? ALLOW_W'(NUM_PASS) : rest[ALLOW_W-1:0];
    return allow;
  endfunction

  // LIMIT HEADROOM
  // Limit less a window sum, clipped to 0..ceiling. Every window sum fits in ACT_LIMIT_W bits.
  function automatic logic [ACT_LIMIT_W-1:0] limit_room(input logic [ACT_LIMIT_W-1:0] limit,
                                                        input logic [ACT_LIMIT_W-1:0] sum,
                                                        input logic [ACT_LIMIT_W-1:0] ceiling);
    logic signed [ACT_LIMIT_W+1:0] diff;
    diff = signed'({2'b00, limit}) - signed'({2'b00, sum});
    if (diff <= 0) return '0;
    if (diff >= signed'({2'b00, ceiling})) return ceiling;
    return diff[ACT_LIMIT_W-1:0];
  endfunction

endpackage
