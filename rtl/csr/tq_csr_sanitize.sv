// Commit sanitizer: clamps a snapshot of the shadow set and computes the period reciprocal.
module tq_csr_sanitize
  import tq_pkg::*;
  import tq_csr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,    // snapshot the shadow set this cycle
    input  cfg_t                       shadow,
    input  logic                       accept,   // result copied to the active set
    output logic                       done,
    output cfg_t                       result,
    output logic [      WINDOWS_W-1:0] windows,
    output logic [NUM_CLAMP_FLAGS-1:0] flags,
    output logic [    CLAMP_SUM_W-1:0] count
);

  // FIELDS THAT A RULE CAN CHANGE
  localparam int unsigned F_BUCKET_LEN = 0;
  localparam int unsigned F_EST_PERIOD = 1;
  localparam int unsigned F_TRRD_S = 2;
  localparam int unsigned F_TRRD_L = 3;
  localparam int unsigned F_TFAW = 4;
  localparam int unsigned F_RANK_LIMIT0 = 5;  // 8 fields, index 4s + r
  localparam int unsigned F_SUBCH_LIMIT0 = 13;  // 2 fields
  localparam int unsigned F_CHAN_LIMIT = 15;
  localparam int unsigned F_MIN_SHARE = 16;
  localparam int unsigned F_RD_RATE0 = 17;  // 2 fields
  localparam int unsigned F_WR_RATE0 = 19;  // 2 fields
  localparam int unsigned F_RD_DEPTH0 = 21;  // 2 fields
  localparam int unsigned F_WR_DEPTH0 = 23;  // 2 fields
  localparam int unsigned F_RAMP_ACT = 25;
  localparam int unsigned F_RAMP_RATE = 26;
  localparam int unsigned F_EMER_ACT = 27;
  localparam int unsigned F_EMER_RD = 28;
  localparam int unsigned F_EMER_WR = 29;
  localparam int unsigned F_STARVE = 30;
  localparam int unsigned F_TREFI = 31;
  localparam int unsigned F_POSTPONE = 32;
  localparam int unsigned F_PULLIN = 33;
  localparam int unsigned F_PULLIN_TIMEOUT = 34;
  localparam int unsigned F_RAAIMT = 35;
  localparam int unsigned F_RAAMMT = 36;
  localparam int unsigned F_REF_DEC = 37;
  localparam int unsigned F_THERM_UP1 = 38;  // THERM_UP1 to 3, THERM_UP0 has no rule
  localparam int unsigned F_THERM_ACT0 = 41;  // 4 fields
  localparam int unsigned F_THERM_RD0 = 45;  // 4 fields
  localparam int unsigned F_THERM_WR0 = 49;  // 4 fields
  localparam int unsigned F_SAFE_STEP = 53;
  localparam int unsigned F_PWR_LIMIT = 54;
  localparam int unsigned F_SETPOINT = 55;
  localparam int unsigned F_SAFE_BUDGET = 56;
  localparam int unsigned F_BUDGET_MIN = 57;
  localparam int unsigned F_BUDGET_MAX = 58;
  localparam int unsigned F_PT_MIN = 59;
  localparam int unsigned F_PT_SLEW = 60;
  localparam int unsigned F_PT_STALE = 61;
  localparam int unsigned F_PT_STUCK = 62;
  localparam int unsigned F_PT_BAD = 63;
  localparam int unsigned F_PT_GOOD = 64;
  localparam int unsigned F_TT_MIN = 65;
  localparam int unsigned F_TT_SLEW = 66;
  localparam int unsigned F_TT_STALE = 67;
  localparam int unsigned F_TT_STUCK = 68;
  localparam int unsigned F_TT_BAD = 69;
  localparam int unsigned F_TT_GOOD = 70;
  localparam int unsigned F_PD_IDLE = 71;
  localparam int unsigned F_CREDIT_DEPTH = 72;
  localparam int unsigned F_BUDGET_STEP = 73;
  localparam int unsigned F_POOL_STEP = 74;
  localparam int unsigned F_POOL_FLOOR = 75;
  localparam int unsigned F_POOL_MAX_BORROW = 76;
  localparam int unsigned F_POOL_ROUND = 77;
  localparam int unsigned F_POOL_LEASE = 78;
  localparam int unsigned F_TENANT_LIMIT0 = 79;  // 8 fields, index tenant
  localparam int unsigned F_RH_HOT = 87;
  localparam int unsigned F_RH_GAP = 88;
  localparam int unsigned F_RH_BURST = 89;
  localparam int unsigned NUM_FIELDS = 90;

  // Consistency rules count on their own, apart from the field's own rule
  localparam int unsigned F_SHARE_SUBCH = 90;
  localparam int unsigned F_SHARE_CHAN = 91;
  localparam int unsigned F_STARVE_CAP = 92;
  localparam int unsigned F_RH_HOT_MMT = 93;
  localparam int unsigned NUM_CHANGES = 94;

  localparam int unsigned GROUP_W = 8;
  localparam int unsigned NUM_GROUPS = (NUM_CHANGES + GROUP_W - 1) / GROUP_W;
  localparam int unsigned GROUP_SUM_W = 4;

  // The read and write caps must serve one command of every rank of a subchannel within the bound
  localparam int unsigned SERVE_W = $clog2(NUM_RANKS) + 9;
  localparam logic [SERVE_W-1:0] SERVE_TOKENS = SERVE_W'(NUM_RANKS * 256);
  localparam int unsigned SHARE_SUBCH_SHIFT = $clog2(NUM_RANKS);
  localparam int unsigned SHARE_CHAN_SHIFT = $clog2(NUM_SUBCH * NUM_RANKS);
  localparam int unsigned PAIRS_PER_SUBCH = NUM_RANKS / 2;
  localparam int unsigned NUM_PAIRS = NUM_SUBCH * PAIRS_PER_SUBCH;

  localparam int unsigned WINDOW_W = WINDOW_LEN_W;
  localparam int unsigned CEIL_W = 13;  // ceil(8 * W / TFAW) is at most 4096
  localparam logic [PERIOD_W:0] PERIOD_LIMIT = (PERIOD_W + 1)'(1) << PERIOD_W;
  localparam logic [ROUND_W-1:0] ROUND_MIN = ROUND_W'(8);

  typedef enum logic [2:0] {
    S_IDLE,
    S_LEN,
    S_TRRD_L,
    S_TFAW,
    S_RUN,
    S_COUNT,
    S_SUM,
    S_READY
  } state_e;

  typedef enum logic [2:0] {
    A_IDLE,
    A_DIVIDE,
    A_FLOOR,
    A_ROUND,
    A_RECIP,
    A_DONE
  } period_state_e;

  typedef enum logic [3:0] {
    B_IDLE,
    B_DIVIDE,
    B_CEIL,
    B_CHAN,
    B_SUBCH,
    B_RANK,
    B_PAIR,
    B_SHARE,
    B_SHARE_SUBCH,
    B_SHARE_CHAN,
    B_DONE
  } limit_state_e;

  typedef enum logic [1:0] {
    C_IDLE,
    C_DIVIDE,
    C_BOUND,
    C_DONE
  } starve_state_e;

  // RULE HELPERS
  function automatic logic [15:0] at_least(input logic [15:0] value, input logic [15:0] low);
    return (value < low) ? low : value;
  endfunction

  function automatic logic [15:0] at_most(input logic [15:0] value, input logic [15:0] high);
    return (value > high) ? high : value;
  endfunction

  function automatic logic [15:0] clamp_into(input logic [15:0] value, input logic [15:0] low,
                                             input logic [15:0] high);
    return at_most(at_least(value, low), high);
  endfunction

  function automatic logic [15:0] not_zero(input logic [15:0] value);
    return (value == '0) ? 16'd1 : value;
  endfunction

  function automatic logic [RATE_W-1:0] rate_rule(input logic [RATE_W-1:0] value);
    return RATE_W'(at_most(not_zero(16'(value)), 16'(RATE_FULL)));
  endfunction

  function automatic logic [DEPTH_W-1:0] depth_rule(input logic [DEPTH_W-1:0] value);
    return DEPTH_W'(at_least(16'(value), 16'd2));
  endfunction

  function automatic logic [EDEPTH_W-1:0] depth_at_least(input logic [EDEPTH_W-1:0] value,
                                                         input logic [EDEPTH_W-1:0] low);
    return (value < low) ? low : value;
  endfunction

  // Temperatures are two's complement
  function automatic logic [TEMP_W-1:0] above_previous(input logic [TEMP_W-1:0] value,
                                                       input logic [TEMP_W-1:0] previous);
    return ($signed(value) > $signed(previous)) ? value : previous + 1'b1;
  endfunction

  function automatic logic [TEMP_W-1:0] not_above(input logic [TEMP_W-1:0] value,
                                                  input logic [TEMP_W-1:0] high);
    return ($signed(value) > $signed(high)) ? high : value;
  endfunction

  // FIELD COMPARISON
  // Fields without a rule are left out.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NUM_FIELDS-1:0] field_diff(input cfg_t a, input cfg_t b);
    logic [NUM_FIELDS-1:0] d;
    d               = '0;
    d[F_BUCKET_LEN] = (a.bucket_len != b.bucket_len);
    d[F_EST_PERIOD] = (a.est_period != b.est_period);
    d[F_TRRD_S]     = (a.trrd_s != b.trrd_s);
    d[F_TRRD_L]     = (a.trrd_l != b.trrd_l);
    d[F_TFAW]       = (a.tfaw != b.tfaw);
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        d[F_RANK_LIMIT0+s*RANK_SLOTS+r] = (a.rank_act_limit[s][r] != b.rank_act_limit[s][r]);
      end
      d[F_SUBCH_LIMIT0+s] = (a.subch_act_limit[s] != b.subch_act_limit[s]);
      d[F_RD_RATE0+s]     = (a.rd_rate[s] != b.rd_rate[s]);
      d[F_WR_RATE0+s]     = (a.wr_rate[s] != b.wr_rate[s]);
      d[F_RD_DEPTH0+s]    = (a.rd_depth[s] != b.rd_depth[s]);
      d[F_WR_DEPTH0+s]    = (a.wr_depth[s] != b.wr_depth[s]);
    end
    d[F_CHAN_LIMIT]     = (a.chan_act_limit != b.chan_act_limit);
    d[F_MIN_SHARE]      = (a.min_share != b.min_share);
    d[F_RAMP_ACT]       = (a.ramp_act != b.ramp_act);
    d[F_RAMP_RATE]      = (a.ramp_rate != b.ramp_rate);
    d[F_EMER_ACT]       = (a.emer_act_limit != b.emer_act_limit);
    d[F_EMER_RD]        = (a.emer_rd_rate != b.emer_rd_rate);
    d[F_EMER_WR]        = (a.emer_wr_rate != b.emer_wr_rate);
    d[F_STARVE]         = (a.starve_bound != b.starve_bound);
    d[F_TREFI]          = (a.trefi != b.trefi);
    d[F_POSTPONE]       = (a.postpone_limit != b.postpone_limit);
    d[F_PULLIN]         = (a.pullin_limit != b.pullin_limit);
    d[F_PULLIN_TIMEOUT] = (a.pullin_timeout != b.pullin_timeout);
    d[F_RAAIMT]         = (a.raaimt != b.raaimt);
    d[F_RAAMMT]         = (a.raammt != b.raammt);
    d[F_REF_DEC]        = (a.raa_ref_dec != b.raa_ref_dec);
    for (int unsigned k = 1; k < THERM_STEPS; k++) begin
      d[F_THERM_UP1+k-1] = (a.therm_up[k] != b.therm_up[k]);
    end
    for (int unsigned k = 0; k < THERM_STEPS; k++) begin
      d[F_THERM_ACT0+k] = (a.therm_act_limit[k] != b.therm_act_limit[k]);
      d[F_THERM_RD0+k]  = (a.therm_rd_rate[k] != b.therm_rd_rate[k]);
      d[F_THERM_WR0+k]  = (a.therm_wr_rate[k] != b.therm_wr_rate[k]);
    end
    d[F_SAFE_STEP] = (a.therm_safe_step != b.therm_safe_step);
    d[F_PWR_LIMIT] = (a.pwr_limit != b.pwr_limit);
    d[F_SETPOINT]  = (a.setpoint_step != b.setpoint_step);
    d[F_SAFE_BUDGET] = (a.safe_budget != b.safe_budget);
    d[F_BUDGET_MIN]  = (a.budget_min != b.budget_min);
    d[F_BUDGET_MAX]  = (a.budget_max != b.budget_max);
    d[F_PT_MIN]    = (a.pt_min != b.pt_min);
    d[F_PT_SLEW]   = (a.pt_slew != b.pt_slew);
    d[F_PT_STALE]  = (a.pt_stale != b.pt_stale);
    d[F_PT_STUCK]  = (a.pt_stuck != b.pt_stuck);
    d[F_PT_BAD]    = (a.pt_bad_run != b.pt_bad_run);
    d[F_PT_GOOD]   = (a.pt_good_run != b.pt_good_run);
    d[F_TT_MIN]    = (a.tt_min != b.tt_min);
    d[F_TT_SLEW]   = (a.tt_slew != b.tt_slew);
    d[F_TT_STALE]  = (a.tt_stale != b.tt_stale);
    d[F_TT_STUCK]  = (a.tt_stuck != b.tt_stuck);
    d[F_TT_BAD]    = (a.tt_bad_run != b.tt_bad_run);
    d[F_TT_GOOD]   = (a.tt_good_run != b.tt_good_run);
    d[F_PD_IDLE]   = (a.pd_idle != b.pd_idle);
    d[F_CREDIT_DEPTH] = (a.credit_depth != b.credit_depth);
    d[F_BUDGET_STEP]  = (a.budget_step != b.budget_step);
    d[F_POOL_STEP]       = (a.pool_step != b.pool_step);
    d[F_POOL_FLOOR]      = (a.pool_floor != b.pool_floor);
    d[F_POOL_MAX_BORROW] = (a.pool_max_borrow != b.pool_max_borrow);
    d[F_POOL_ROUND]      = (a.pool_round != b.pool_round);
    d[F_POOL_LEASE]      = (a.pool_lease != b.pool_lease);
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      d[F_TENANT_LIMIT0+t] = (a.tenant_act_limit[t] != b.tenant_act_limit[t]);
    end
    d[F_RH_HOT]   = (a.rh_hot != b.rh_hot);
    d[F_RH_GAP]   = (a.rh_gap != b.rh_gap);
    d[F_RH_BURST] = (a.rh_burst != b.rh_burst);
    return d;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STATE
  state_e state_q;
  period_state_e period_q;
  limit_state_e limit_q;
  starve_state_e starve_q;
  cfg_t work_q;
  cfg_t next;
  logic [NUM_FIELDS-1:0] diff;
  logic [NUM_CHANGES-1:0] changes;
  logic [NUM_CHANGES-1:0] changed_q;
  logic [WINDOW_W-1:0] window_q;  // 16 x sanitized BUCKET_LEN
  logic [WINDOWS_W-1:0] windows_q;
  logic [PERIOD_W-1:0] multiple_q;  // EST_PERIOD rounded down to W
  logic [WINDOW_W-1:0] ceiling_q;  // C
  logic [NUM_PAIRS-1:0][ACT_LIMIT_W-1:0] pair_min_q;
  logic [NUM_GROUPS-1:0][GROUP_SUM_W-1:0] group_sum_q;
  logic [CLAMP_SUM_W-1:0] count_q;

  // DIVIDERS
  logic period_start;
  logic period_done;
  logic [WINDOWS_W-1:0] period_quotient;
  logic [WINDOW_W-1:0] period_remainder;

  logic ceiling_start;
  logic ceiling_done;
  logic [CEIL_W-1:0] ceiling_quotient;
  logic [DIST_W-1:0] ceiling_remainder;

  logic recip_start;
  logic recip_done;
  logic [26:0] recip_quotient;
  logic [PERIOD_W-1:0] recip_remainder;

  logic starve_start;
  logic starve_done;
  logic [SERVE_W-1:0] serve_quotient;
  logic [RATE_W-1:0] serve_remainder;
  logic [RATE_W-1:0] slowest_rate;

  logic [PERIOD_W-1:0] rounded_period;
  logic [WINDOWS_W-1:0] rounded_windows;

  assign period_start  = (state_q == S_TRRD_L);
  assign ceiling_start = (state_q == S_TFAW);
  assign recip_start   = (period_q == A_ROUND);
  assign starve_start  = (state_q == S_TRRD_L);

  tq_csr_divide #(
      .DIVIDEND_W(PERIOD_W),
      .DIVISOR_W (WINDOW_W),
      .QUOTIENT_W(WINDOWS_W)
  ) u_period_divide (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (period_start),
      .dividend (work_q.est_period),
      .divisor  (window_q),
      .done     (period_done),
      .quotient (period_quotient),
      .remainder(period_remainder)
  );

  // TFAW is sanitized in the start cycle, so the divisor is taken from next
  tq_csr_divide #(
      .DIVIDEND_W(WINDOW_W + 3),
      .DIVISOR_W (DIST_W),
      .QUOTIENT_W(CEIL_W)
  ) u_ceiling_divide (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (ceiling_start),
      .dividend ({window_q, 3'b000}),
      .divisor  (next.tfaw),
      .done     (ceiling_done),
      .quotient (ceiling_quotient),
      .remainder(ceiling_remainder)
  );

  // 2^32 / EST_PERIOD with EST_PERIOD >= 64, so the quotient has 27 bits
  tq_csr_divide #(
      .DIVIDEND_W(33),
      .DIVISOR_W (PERIOD_W),
      .QUOTIENT_W(27)
  ) u_recip_divide (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (recip_start),
      .dividend (33'h1_0000_0000),
      .divisor  (rounded_period),
      .done     (recip_done),
      .quotient (recip_quotient),
      .remainder(recip_remainder)
  );

  // Rates are sanitized in S_LEN, so the divisor is at least 1
  always_comb begin
    slowest_rate = work_q.rd_rate[0];
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      slowest_rate = RATE_W'(at_most(16'(slowest_rate), 16'(work_q.rd_rate[s])));
      slowest_rate = RATE_W'(at_most(16'(slowest_rate), 16'(work_q.wr_rate[s])));
    end
  end

  tq_csr_divide #(
      .DIVIDEND_W(SERVE_W + 1),
      .DIVISOR_W (RATE_W),
      .QUOTIENT_W(SERVE_W)
  ) u_serve_divide (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (starve_start),
      .dividend ({1'b0, SERVE_TOKENS}),
      .divisor  (slowest_rate),
      .done     (starve_done),
      .quotient (serve_quotient),
      .remainder(serve_remainder)
  );

  // PERIOD ROUNDING
  // A period that rounds up past the field keeps the multiple below it, which is the largest
  // multiple of W that fits because the period itself fits.
  logic [PERIOD_W:0] rounded_up;
  logic              round_needed;

  always_comb begin
    rounded_up   = {1'b0, multiple_q} + (PERIOD_W + 1)'(window_q);
    round_needed = (period_remainder != '0) || (period_quotient == '0);
    if (round_needed && (rounded_up < PERIOD_LIMIT)) begin
      rounded_period  = rounded_up[PERIOD_W-1:0];
      rounded_windows = period_quotient + 1'b1;
    end else begin
      rounded_period  = multiple_q;
      rounded_windows = period_quotient;
    end
  end

  // RULES
  logic [ACT_LIMIT_W-1:0] ceiling;
  logic [ACT_LIMIT_W-1:0] ceiling_x2;
  logic [ACT_LIMIT_W-1:0] ceiling_x4;
  logic [ACT_LIMIT_W-1:0] share_limit;
  logic [     CEIL_W-1:0] faw_rounds;
  logic [ACT_LIMIT_W-1:0] faw_acts;
  logic [ACT_LIMIT_W-1:0] subch_smallest;
  logic [ACT_LIMIT_W-1:0] subch_share;
  logic [ACT_LIMIT_W-1:0] chan_share;
  logic [    BOUND_W-1:0] serve_cycles;

  assign ceiling = ACT_LIMIT_W'(ceiling_q);
  assign ceiling_x2 = ACT_LIMIT_W'(ceiling_q) << 1;
  assign ceiling_x4 = ACT_LIMIT_W'(ceiling_q) << 2;
  assign faw_rounds = ceiling_quotient + CEIL_W'(ceiling_remainder != '0);
  assign faw_acts = ACT_LIMIT_W'(faw_rounds) << 2;

  always_comb begin
    subch_smallest = work_q.subch_act_limit[0];
    for (int unsigned s = 1; s < NUM_SUBCH; s++) begin
      subch_smallest = at_most(subch_smallest, work_q.subch_act_limit[s]);
    end
  end

  assign subch_share  = not_zero(subch_smallest >> SHARE_SUBCH_SHIFT);
  assign chan_share   = not_zero(work_q.chan_act_limit >> SHARE_CHAN_SHIFT);
  assign serve_cycles = BOUND_W'(serve_quotient) + BOUND_W'(serve_remainder != '0);

  always_comb begin
    share_limit = pair_min_q[0];
    for (int unsigned p = 1; p < NUM_PAIRS; p++) begin
      share_limit = at_most(share_limit, pair_min_q[p]);
    end
  end

  // The energy credit must hold one cycle of the heaviest throttled passes, four of them
  logic [EDEPTH_W-1:0] credit_floor;

  assign credit_floor = EDEPTH_W'(heaviest_weight(work_q.ew_act, work_q.ew_rd, work_q.ew_wr)) << 2;

  always_comb begin
    next = work_q;

    // Base fields and the independent rules
    case (state_q)
      S_LEN: begin
        next.bucket_len = BUCKET_LEN_W'(at_most(at_least(16'(work_q.bucket_len), 16'd4), 16'd256));
        next.trrd_s     = DIST_W'(at_least(16'(work_q.trrd_s), 16'd8));
        for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
          next.rd_rate[s]  = rate_rule(work_q.rd_rate[s]);
          next.wr_rate[s]  = rate_rule(work_q.wr_rate[s]);
          next.rd_depth[s] = depth_rule(work_q.rd_depth[s]);
          next.wr_depth[s] = depth_rule(work_q.wr_depth[s]);
        end
        next.ramp_act       = not_zero(work_q.ramp_act);
        next.ramp_rate      = RATE_W'(not_zero(16'(work_q.ramp_rate)));
        next.emer_rd_rate   = rate_rule(work_q.emer_rd_rate);
        next.emer_wr_rate   = rate_rule(work_q.emer_wr_rate);
        next.starve_bound   = at_least(work_q.starve_bound, 16'd16);
        next.trefi          = at_least(work_q.trefi, 16'd64);
        next.postpone_limit = REF_LIMIT_W'(at_most(not_zero(16'(work_q.postpone_limit)), 16'd8));
        next.pullin_limit   = REF_LIMIT_W'(at_most(16'(work_q.pullin_limit), 16'd8));
        next.pullin_timeout = not_zero(work_q.pullin_timeout);
        next.raaimt         = RAA_W'(not_zero(16'(work_q.raaimt)));
        next.therm_up[1]    = above_previous(work_q.therm_up[1], work_q.therm_up[0]);
        for (int unsigned k = 0; k < THERM_STEPS; k++) begin
          next.therm_rd_rate[k] = rate_rule(work_q.therm_rd_rate[k]);
          next.therm_wr_rate[k] = rate_rule(work_q.therm_wr_rate[k]);
        end
        next.therm_safe_step = STEP_W'(at_most(16'(work_q.therm_safe_step), 16'd4));
        next.pwr_limit       = not_zero(work_q.pwr_limit);
        next.setpoint_step   = not_zero(work_q.setpoint_step);
        next.budget_max      = not_zero(work_q.budget_max);
        next.pt_min          = at_most(work_q.pt_min, work_q.pt_max);
        next.pt_slew         = not_zero(work_q.pt_slew);
        next.pt_stale        = not_zero(work_q.pt_stale);
        next.pt_stuck        = RUN_W'(not_zero(16'(work_q.pt_stuck)));
        next.pt_bad_run      = RUN_W'(not_zero(16'(work_q.pt_bad_run)));
        next.pt_good_run     = RUN_W'(not_zero(16'(work_q.pt_good_run)));
        next.tt_min          = not_above(work_q.tt_min, work_q.tt_max);
        next.tt_slew         = not_zero(work_q.tt_slew);
        next.tt_stale        = not_zero(work_q.tt_stale);
        next.tt_stuck        = RUN_W'(not_zero(16'(work_q.tt_stuck)));
        next.tt_bad_run      = RUN_W'(not_zero(16'(work_q.tt_bad_run)));
        next.tt_good_run     = RUN_W'(not_zero(16'(work_q.tt_good_run)));
        next.pd_idle         = not_zero(work_q.pd_idle);
        next.credit_depth    = depth_at_least(work_q.credit_depth, credit_floor);
        next.budget_step     = BSTEP_W'(not_zero(16'(work_q.budget_step)));
        next.pool_step       = POOL_W'(not_zero(16'(work_q.pool_step)));
        next.pool_max_borrow = POOL_W'(not_zero(16'(work_q.pool_max_borrow)));
        next.pool_round      = at_least(work_q.pool_round, ROUND_MIN);
        next.rh_hot          = RAA_W'(not_zero(16'(work_q.rh_hot)));
        next.rh_gap          = not_zero(work_q.rh_gap);
        next.rh_burst        = RH_BURST_W'(not_zero(16'(work_q.rh_burst)));
      end
      S_TRRD_L: begin
        next.trrd_l      = DIST_W'(at_least(16'(work_q.trrd_l), 16'(work_q.trrd_s)));
        next.raammt      = RAA_W'(at_least(16'(work_q.raammt), 16'(work_q.raaimt)));
        next.therm_up[2] = above_previous(work_q.therm_up[2], work_q.therm_up[1]);
        next.budget_min  = at_most(work_q.budget_min, work_q.budget_max);
        next.pool_floor  = at_most(work_q.pool_floor, work_q.pwr_limit);
        if (work_q.pool_lease < LEASE_W'(work_q.pool_round)) begin
          next.pool_lease = LEASE_W'(work_q.pool_round);
        end
      end
      S_TFAW: begin
        next.tfaw        = DIST_W'(at_least(16'(work_q.tfaw), 16'(work_q.trrd_l)));
        next.raa_ref_dec = RAA_W'(at_most(16'(work_q.raa_ref_dec), 16'(work_q.raammt)));
        next.therm_up[3] = above_previous(work_q.therm_up[3], work_q.therm_up[2]);
        next.safe_budget = clamp_into(work_q.safe_budget, work_q.budget_min, work_q.budget_max);
        if (work_q.rh_hot >= work_q.raammt) begin
          next.rh_hot = RAA_W'(not_zero(16'(work_q.raammt - 1'b1)));
        end
      end
      default: ;
    endcase

    // Estimation period and its reciprocal
    case (period_q)
      A_ROUND: next.est_period = rounded_period;
      A_RECIP: begin
        if (recip_done) begin
          next.est_recip = RECIP_W'(recip_quotient);
        end
      end
      default: ;
    endcase

    // Activate limits against the ceiling, then against each other
    case (limit_q)
      B_CHAN: next.chan_act_limit = at_most(not_zero(work_q.chan_act_limit), ceiling_x4);
      B_SUBCH: begin
        for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
          next.subch_act_limit[s] = at_most(
              at_most(not_zero(work_q.subch_act_limit[s]), ceiling_x2), work_q.chan_act_limit);
        end
      end
      B_RANK: begin
        for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
          for (int unsigned r = 0; r < NUM_RANKS; r++) begin
            next.rank_act_limit[s][r] = at_most(
                at_most(not_zero(work_q.rank_act_limit[s][r]), ceiling), work_q.subch_act_limit[s]);
          end
        end
        next.emer_act_limit = at_most(not_zero(work_q.emer_act_limit), ceiling);
        for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
          next.tenant_act_limit[t] = at_most(not_zero(work_q.tenant_act_limit[t]), ceiling_x4);
          if (work_q.mode[MODE_BUDGET]) begin
            next.tenant_act_limit[t] = at_most(next.tenant_act_limit[t], work_q.chan_act_limit);
          end
        end
        for (int unsigned k = 0; k < THERM_STEPS; k++) begin
          next.therm_act_limit[k] = at_most(not_zero(work_q.therm_act_limit[k]), ceiling);
        end
      end
      B_SHARE: next.min_share = at_most(not_zero(work_q.min_share), share_limit);
      B_SHARE_SUBCH: next.min_share = at_most(work_q.min_share, subch_share);
      B_SHARE_CHAN: next.min_share = at_most(work_q.min_share, chan_share);
      default: ;
    endcase

    // Starvation bound against the read and write caps
    if (starve_q == C_BOUND) begin
      next.starve_bound = at_least(work_q.starve_bound, serve_cycles);
    end
  end

  // CHANGES
  // A consistency rule records its change apart from the field's own rule.
  always_comb begin
    diff    = field_diff(work_q, next);
    changes = NUM_CHANGES'(diff);
    if (limit_q == B_SHARE_SUBCH) begin
      changes[F_SHARE_SUBCH] = diff[F_MIN_SHARE];
      changes[F_MIN_SHARE]   = 1'b0;
    end
    if (limit_q == B_SHARE_CHAN) begin
      changes[F_SHARE_CHAN] = diff[F_MIN_SHARE];
      changes[F_MIN_SHARE]  = 1'b0;
    end
    if (starve_q == C_BOUND) begin
      changes[F_STARVE_CAP] = diff[F_STARVE];
      changes[F_STARVE]     = 1'b0;
    end
    if (state_q == S_TFAW) begin
      changes[F_RH_HOT_MMT] = diff[F_RH_HOT];
      changes[F_RH_HOT]     = 1'b0;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= S_IDLE;
      period_q <= A_IDLE;
      limit_q  <= B_IDLE;
      starve_q <= C_IDLE;
    end else begin
      case (state_q)
        S_IDLE:  if (start) state_q <= S_LEN;
        S_LEN:   state_q <= S_TRRD_L;
        S_TRRD_L: begin
          state_q  <= S_TFAW;
          period_q <= A_DIVIDE;
          starve_q <= C_DIVIDE;
        end
        S_TFAW: begin
          state_q <= S_RUN;
          limit_q <= B_DIVIDE;
        end
        S_RUN: begin
          if ((period_q == A_DONE) && (limit_q == B_DONE) && (starve_q == C_DONE)) begin
            state_q  <= S_COUNT;
            period_q <= A_IDLE;
            limit_q  <= B_IDLE;
            starve_q <= C_IDLE;
          end
        end
        S_COUNT: state_q <= S_SUM;
        S_SUM:   state_q <= S_READY;
        S_READY: if (accept) state_q <= S_IDLE;
        default: state_q <= S_IDLE;
      endcase

      case (period_q)
        A_DIVIDE: if (period_done) period_q <= A_FLOOR;
        A_FLOOR:  period_q <= A_ROUND;
        A_ROUND:  period_q <= A_RECIP;
        A_RECIP:  if (recip_done) period_q <= A_DONE;
        default:  ;
      endcase

      case (limit_q)
        B_DIVIDE: if (ceiling_done) limit_q <= B_CEIL;
        B_CEIL: limit_q <= B_CHAN;
        B_CHAN: limit_q <= B_SUBCH;
        B_SUBCH: limit_q <= B_RANK;
        B_RANK: limit_q <= B_PAIR;
        B_PAIR: limit_q <= B_SHARE;
        B_SHARE: limit_q <= B_SHARE_SUBCH;
        B_SHARE_SUBCH: limit_q <= B_SHARE_CHAN;
        B_SHARE_CHAN: limit_q <= B_DONE;
        default: ;
      endcase

      case (starve_q)
        C_DIVIDE: if (starve_done) starve_q <= C_BOUND;
        C_BOUND:  starve_q <= C_DONE;
        default:  ;
      endcase
    end
  end

  // WORKING SET
  always_ff @(posedge clk) begin
    if ((state_q == S_IDLE) && start) begin
      work_q    <= shadow;
      changed_q <= '0;
    end else begin
      work_q    <= next;
      changed_q <= changed_q | changes;
    end
    if (period_q == A_ROUND) begin
      windows_q <= rounded_windows;
    end
  end

  // INTERMEDIATE VALUES
  always_ff @(posedge clk) begin
    if (state_q == S_LEN) begin
      window_q <= WINDOW_W'(next.bucket_len) << 4;
    end
    if (period_q == A_FLOOR) begin
      multiple_q <= work_q.est_period - PERIOD_W'(period_remainder);
    end
    if (limit_q == B_CEIL) begin
      ceiling_q <= WINDOW_W'(at_most(16'(window_q), faw_acts));
    end
    if (limit_q == B_PAIR) begin
      for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
        pair_min_q[p] <= at_most(
            work_q.rank_act_limit[p/PAIRS_PER_SUBCH][2*(p%PAIRS_PER_SUBCH)],
            work_q.rank_act_limit[p/PAIRS_PER_SUBCH][2*(p%PAIRS_PER_SUBCH)+1]
        );
      end
    end
  end

  // CLAMPED FIELD COUNT
  logic [        NUM_GROUPS-1:0][GROUP_SUM_W-1:0] group_sum;
  logic [       GROUP_SUM_W+1:0]                  quad_sum_a;
  logic [       GROUP_SUM_W+1:0]                  quad_sum_b;
  logic [       GROUP_SUM_W+1:0]                  tail_sum;
  logic [NUM_GROUPS*GROUP_W-1:0]                  changed_padded;

  assign changed_padded = (NUM_GROUPS * GROUP_W)'(changed_q);

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_sum[g] = '0;
      for (int unsigned b = 0; b < GROUP_W; b++) begin
        group_sum[g] = group_sum[g] + GROUP_SUM_W'(changed_padded[g*GROUP_W+b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_COUNT) begin
      group_sum_q <= group_sum;
    end
  end

  assign quad_sum_a = (GROUP_SUM_W + 2)'(group_sum_q[0]) + (GROUP_SUM_W + 2)'(group_sum_q[1])
                    + (GROUP_SUM_W + 2)'(group_sum_q[2]) + (GROUP_SUM_W + 2)'(group_sum_q[3]);
  assign quad_sum_b = (GROUP_SUM_W + 2)'(group_sum_q[4]) + (GROUP_SUM_W + 2)'(group_sum_q[5])
                    + (GROUP_SUM_W + 2)'(group_sum_q[6]) + (GROUP_SUM_W + 2)'(group_sum_q[7]);
  assign tail_sum = (GROUP_SUM_W + 2)'(group_sum_q[8]) + (GROUP_SUM_W + 2)'(group_sum_q[9])
                  + (GROUP_SUM_W + 2)'(group_sum_q[10]) + (GROUP_SUM_W + 2)'(group_sum_q[11]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (state_q == S_SUM) begin
      count_q <= CLAMP_SUM_W'(quad_sum_a) + CLAMP_SUM_W'(quad_sum_b) + CLAMP_SUM_W'(tail_sum);
    end
  end

  // CLAMP FLAGS
  always_comb begin
    flags                 = '0;
    flags[CLF_BUCKET_LEN] = changed_q[F_BUCKET_LEN];
    flags[CLF_EST_PERIOD] = changed_q[F_EST_PERIOD];
    flags[CLF_TRRD_S]     = changed_q[F_TRRD_S];
    flags[CLF_TRRD_L]     = changed_q[F_TRRD_L];
    flags[CLF_TFAW]       = changed_q[F_TFAW];
    for (int unsigned i = 0; i < NUM_SUBCH * RANK_SLOTS; i++) begin
      flags[CLF_RANK_LIMIT0+i] = changed_q[F_RANK_LIMIT0+i];
    end
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      flags[CLF_SUBCH_LIMIT0+s] = changed_q[F_SUBCH_LIMIT0+s];
      flags[CLF_RD_RATE0+s]     = changed_q[F_RD_RATE0+s];
      flags[CLF_WR_RATE0+s]     = changed_q[F_WR_RATE0+s];
    end
    flags[CLF_CHAN_LIMIT]     = changed_q[F_CHAN_LIMIT];
    flags[CLF_MIN_SHARE]      = changed_q[F_MIN_SHARE];
    flags[CLF_DEPTH]          = |changed_q[F_WR_DEPTH0+1:F_RD_DEPTH0];
    flags[CLF_RAMP]           = |changed_q[F_RAMP_RATE:F_RAMP_ACT];
    flags[CLF_EMER_ACT]       = changed_q[F_EMER_ACT];
    flags[CLF_EMER_RATE]      = |changed_q[F_EMER_WR:F_EMER_RD];
    flags[CLF_STARVE]         = changed_q[F_STARVE];
    flags[CLF_TREFI]          = changed_q[F_TREFI];
    flags[CLF_POSTPONE]       = changed_q[F_POSTPONE];
    flags[CLF_PULLIN]         = changed_q[F_PULLIN];
    flags[CLF_PULLIN_TIMEOUT] = changed_q[F_PULLIN_TIMEOUT];
    flags[CLF_RAAIMT]         = changed_q[F_RAAIMT];
    flags[CLF_RAAMMT]         = changed_q[F_RAAMMT];
    flags[CLF_RAA_REF_DEC]    = changed_q[F_REF_DEC];
    flags[CLF_THERM_UP]       = |changed_q[F_THERM_ACT0-1:F_THERM_UP1];
    flags[CLF_THERM_ACT]      = |changed_q[F_THERM_RD0-1:F_THERM_ACT0];
    flags[CLF_THERM_RATE]     = |changed_q[F_SAFE_STEP-1:F_THERM_RD0];
    flags[CLF_THERM_SAFE]     = changed_q[F_SAFE_STEP];
    flags[CLF_PWR_LIMIT]      = changed_q[F_PWR_LIMIT];
    flags[CLF_SETPOINT_STEP]  = changed_q[F_SETPOINT];
    flags[CLF_BUDGET]         = |changed_q[F_BUDGET_MAX:F_SAFE_BUDGET];
    flags[CLF_PT_RANGE]       = |changed_q[F_PT_SLEW:F_PT_MIN];
    flags[CLF_PT_TIMING]      = |changed_q[F_PT_GOOD:F_PT_STALE];
    flags[CLF_TT_RANGE]       = |changed_q[F_TT_SLEW:F_TT_MIN];
    flags[CLF_TT_TIMING]      = |changed_q[F_TT_GOOD:F_TT_STALE];
    flags[CLF_PD_IDLE]        = changed_q[F_PD_IDLE];
    flags[CLF_SHARE_SUBCH]    = changed_q[F_SHARE_SUBCH];
    flags[CLF_SHARE_CHAN]     = changed_q[F_SHARE_CHAN];
    flags[CLF_STARVE_CAP]     = changed_q[F_STARVE_CAP];
    flags[CLF_CREDIT_DEPTH]   = changed_q[F_CREDIT_DEPTH];
    flags[CLF_BUDGET_STEP]    = changed_q[F_BUDGET_STEP];
    flags[CLF_POOL_STEP]      = changed_q[F_POOL_STEP];
    flags[CLF_POOL_FLOOR]     = changed_q[F_POOL_FLOOR];
    flags[CLF_POOL_MAX_BORROW] = changed_q[F_POOL_MAX_BORROW];
    flags[CLF_POOL_ROUND]     = changed_q[F_POOL_ROUND];
    flags[CLF_POOL_LEASE]     = changed_q[F_POOL_LEASE];
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      flags[CLF_TENANT_LIMIT0+t] = changed_q[F_TENANT_LIMIT0+t];
    end
    flags[CLF_RH_HOT]         = changed_q[F_RH_HOT];
    flags[CLF_RH_GAP]         = changed_q[F_RH_GAP];
    flags[CLF_RH_BURST]       = changed_q[F_RH_BURST];
    flags[CLF_RH_HOT_MMT]     = changed_q[F_RH_HOT_MMT];
  end

  assign done    = (state_q == S_READY);
  assign result  = work_q;
  assign windows = windows_q;
  assign count   = count_q;

  logic unused_recip;
  assign unused_recip = ^recip_remainder;

endmodule
