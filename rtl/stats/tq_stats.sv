// Statistics counters, readouts and interrupt causes behind the register bus.
module tq_stats
  import tq_pkg::*;
  import tq_csr_pkg::RANK_SLOTS;
(
    input logic               clk,
    input logic               rst_n,
          tq_cfg_if.unit      cfg_if,
          tq_cand_if.stats    cand_if,
          tq_issue_if.unit    issue_if,
          tq_ref_if.unit      ref_if,
          tq_telem_if.unit    telem_if,
          tq_energy_if.unit   energy_if,
          tq_therm_if.unit    therm_if,
          tq_loop_if.unit     loop_if,
          tq_ecredit_if.unit  ecredit_if,
          tq_pool_if.stats    pool_if,
          tq_tenant_if.stats  tenant_if,
          tq_rh_if.stats      rh_if,
          tq_regbus_if.target stats_bus
);

  // COUNTER MAP
  localparam int unsigned NUM_WITHHELD = NUM_KINDS * NUM_RANKS_TOTAL;
  localparam int unsigned KIND_SLOTS = NUM_SUBCH * RANK_SLOTS;  // WITHHELD registers per kind
  localparam int unsigned C_THROTTLED = 0;
  localparam int unsigned C_FORCED = 1;
  localparam int unsigned C_UNRECOGNIZED = 2;
  localparam int unsigned C_FALLBACK = 3;
  localparam int unsigned C_EMERGENCY = 4;
  localparam int unsigned C_WITHHELD0 = 5;
  localparam int unsigned C_PT_REJECT0 = C_WITHHELD0 + NUM_WITHHELD;
  localparam int unsigned C_TT_REJECT0 = C_PT_REJECT0 + NUM_REJECT;
  localparam int unsigned C_POOL0 = C_TT_REJECT0 + NUM_REJECT;
  localparam int unsigned NUM_POOL_COUNTERS = 8;
  localparam int unsigned C_TENANT0 = C_POOL0 + NUM_POOL_COUNTERS;
  localparam int unsigned C_RH_WITHHELD0 = C_TENANT0 + NUM_TENANTS;
  localparam int unsigned C_RH_DROPPED = C_RH_WITHHELD0 + NUM_RANKS_TOTAL;
  localparam int unsigned C_RAA_LEFT_OUT0 = C_RH_DROPPED + 1;
  localparam int unsigned NUM_COUNTERS = C_RAA_LEFT_OUT0 + NUM_SUBCH;
  localparam int unsigned INC_W = 4;  // up to eight candidates in one cycle
  localparam int unsigned HOT_COUNT_W = BANK_W + 1;  // 0 to NUM_BANKS
  localparam int unsigned HOT_FIELD_W = 8;  // RH_HOT_BANKS field pitch
  localparam int unsigned FORCE_HOT_LSB = 16;  // RH_FORCE.HOT

  // Word offsets inside the statistics block, from REG_THROTTLED_CYCLES. The counters and readouts
  // decode in 0x800 to 0xBFC.
  localparam int unsigned WORD_W = 9;
  localparam logic [WORD_W-1:0] W_WITHHELD0 = WORD_W'((REG_WITHHELD0 - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_PT_REJECT0 = WORD_W'((REG_PT_REJECT0 - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_TT_REJECT0 = WORD_W'((REG_TT_REJECT0 - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_EST_POWER = WORD_W'((REG_EST_POWER - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_TELEM_POWER = WORD_W'((REG_TELEM_POWER - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_LOOP_BUDGET = WORD_W'((REG_LOOP_BUDGET - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_TEMP_FILT = WORD_W'((REG_TEMP_FILT - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_CREDIT_LEVEL = WORD_W'((REG_CREDIT_LEVEL - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_POOL_LOAN = WORD_W'((REG_POOL_LOAN - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_POOL_LIMIT = WORD_W'((REG_POOL_LIMIT - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_POOL_STATUS = WORD_W'((REG_POOL_STATUS - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_POOL0 = WORD_W'((REG_POOL_TOKENS - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_TENANT_WITHHELD0 =
      WORD_W'((REG_TENANT_WITHHELD0 - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_TENANT_SUM0 = WORD_W'((REG_TENANT_SUM0 - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_TENANT_AT_LIMIT =
      WORD_W'((REG_TENANT_AT_LIMIT - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_RH_WITHHELD0 = WORD_W'((REG_RH_WITHHELD0 - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_RH_DROPPED = WORD_W'((REG_RH_DROPPED - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_RAA_LEFT_OUT0 = WORD_W'((REG_RAA_LEFT_OUT0 - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_RH_HOT_BANKS0 = WORD_W'((REG_RH_HOT_BANKS0 - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_RH_STATUS = WORD_W'((REG_RH_STATUS - STATS_BASE) >> 2);
  localparam logic [WORD_W-1:0] W_RH_FORCE = WORD_W'((REG_RH_FORCE - STATS_BASE) >> 2);

  // EVENTS OF THIS CYCLE
  logic [NUM_COUNTERS-1:0][INC_W-1:0] increment;
  logic [       INC_W-1:0]            forced_lanes;
  logic [       INC_W-1:0]            unknown_lanes;
  logic [ NUM_TENANTS-1:0][INC_W-1:0] tenant_withholds;
  logic [       INC_W-1:0]            dropped_charges;
  logic [   NUM_SUBCH-1:0][INC_W-1:0] raa_left_out;

  always_comb begin
    forced_lanes  = '0;
    unknown_lanes = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        forced_lanes += INC_W'(issue_if.lane[s][l].valid && issue_if.lane[s][l].forced);
        unknown_lanes += INC_W'(issue_if.lane[s][l].valid && issue_if.lane[s][l].cls == CLS_UNKNOWN);
      end
    end

    increment                 = '0;
    increment[C_THROTTLED]    = INC_W'(|issue_if.withheld);
    increment[C_FORCED]       = forced_lanes;
    increment[C_UNRECOGNIZED] = unknown_lanes;
    increment[C_FALLBACK]     = INC_W'(telem_if.fallback);
    increment[C_EMERGENCY]    = INC_W'(therm_if.emergency_rise);
    for (int k = 0; k < NUM_KINDS; k++) begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          increment[C_WITHHELD0+k*NUM_RANKS_TOTAL+s*NUM_RANKS+r] =
              INC_W'(issue_if.withheld[s][r][k]);
        end
      end
    end
    for (int j = 0; j < NUM_REJECT; j++) begin
      increment[C_PT_REJECT0+j] = INC_W'(telem_if.pt_reject[j]);
      increment[C_TT_REJECT0+j] = INC_W'(telem_if.tt_reject[j]);
    end

    // Pool counters in register order, POOL_TOKENS to POOL_UNKNOWN
    increment[C_POOL0+0] = INC_W'(pool_if.events.token);
    increment[C_POOL0+1] = INC_W'(pool_if.events.lend);
    increment[C_POOL0+2] = INC_W'(pool_if.events.borrow);
    increment[C_POOL0+3] = INC_W'(pool_if.events.recall);
    increment[C_POOL0+4] = INC_W'(pool_if.events.expiry);
    increment[C_POOL0+5] = INC_W'(pool_if.events.issue);
    increment[C_POOL0+6] = INC_W'(pool_if.events.dropped);
    increment[C_POOL0+7] = INC_W'(pool_if.events.unknown);

    // Tenant withholds, one for each candidate whatever its rank
    tenant_withholds = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        for (int u = 0; u < NUM_TENANTS; u++) begin
          tenant_withholds[u] += INC_W'(issue_if.tenant_out[s][c] &&
                                        cand_if.cand[s][c].tenant == TENANT_W'(u));
        end
      end
    end
    for (int u = 0; u < NUM_TENANTS; u++) increment[C_TENANT0+u] = tenant_withholds[u];

    // Steering
    dropped_charges = '0;
    raa_left_out    = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        increment[C_RH_WITHHELD0+s*NUM_RANKS+r] = INC_W'(issue_if.steered[s][r]);
        dropped_charges += INC_W'(rh_if.dropped[s][r]);
      end
      for (int c = 0; c < NUM_CAND; c++) begin
        raa_left_out[s] += INC_W'(issue_if.outcome[s][c] == OUT_RAA);
      end
      increment[C_RAA_LEFT_OUT0+s] = raa_left_out[s];
    end
    increment[C_RH_DROPPED] = dropped_charges;
  end

  // REQUEST STAGE
  // A request is held for one cycle and answered from flops in the cycle after that.
  logic                  busy_q;
  logic                  ack_q;
  logic                  write_q;
  logic [APB_ADDR_W-1:0] addr_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [APB_STRB_W-1:0] strb_q;
  logic                  serve;

  assign serve = busy_q && !ack_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      ack_q  <= 1'b0;
    end else begin
      ack_q <= serve;
      if (stats_bus.req) busy_q <= 1'b1;
      else if (ack_q) busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stats_bus.req) begin
      write_q <= stats_bus.write;
      addr_q  <= stats_bus.addr;
      wdata_q <= stats_bus.wdata;
      strb_q  <= stats_bus.strb;
    end
  end

  // DECODE
  logic                    in_counters;
  logic                    in_log;
  logic [      WORD_W-1:0] word;
  logic                    counter_hit;
  logic [NUM_COUNTERS-1:0] counter_select;
  logic                    withheld_hit;
  logic                    tenant_withheld_hit;
  logic                    rh_withheld_hit;
  logic                    hot_banks_hit;
  logic                    rh_status_hit;
  logic                    rh_force_hit;
  logic                    tenant_sum_hit;
  logic                    at_limit_hit;
  logic                    readout_hit;
  logic                    log_status_hit;
  logic                    log_index_hit;
  logic                    log_data_hit;
  logic                    mapped;
  logic                    writable;
  logic [  APB_DATA_W-1:0] byte_mask;

  assign in_counters = addr_q[APB_ADDR_W-1:WORD_W+1] == STATS_BASE[APB_ADDR_W-1:WORD_W+1];
  assign in_log = addr_q[APB_ADDR_W-1:4] == REG_LOG_STATUS[APB_ADDR_W-1:4];
  assign word = addr_q[WORD_W+1:2];

  // WITHHELD and RH_WITHHELD have a register for every rank slot and TENANT_WITHHELD one for every
  // tenant of the map, and those of absent ranks and tenants read 0
  always_comb begin
    counter_select      = '0;
    withheld_hit        = 1'b0;
    tenant_withheld_hit = 1'b0;
    rh_withheld_hit     = 1'b0;
    if (in_counters && addr_q[1:0] == 2'b00) begin
      for (int j = 0; j < C_WITHHELD0; j++) counter_select[j] = word == WORD_W'(j);
      for (int k = 0; k < NUM_KINDS; k++) begin
        for (int s = 0; s < NUM_SUBCH; s++) begin
          for (int r = 0; r < NUM_RANKS; r++) begin
            counter_select[C_WITHHELD0+k*NUM_RANKS_TOTAL+s*NUM_RANKS+r] =
                word == W_WITHHELD0 + WORD_W'(k * KIND_SLOTS + s * RANK_SLOTS + r);
          end
        end
      end
      withheld_hit = word >= W_WITHHELD0 && word < W_WITHHELD0 + WORD_W'(NUM_KINDS * KIND_SLOTS);
      for (int j = 0; j < NUM_REJECT; j++) begin
        counter_select[C_PT_REJECT0+j] = word == W_PT_REJECT0 + WORD_W'(j);
        counter_select[C_TT_REJECT0+j] = word == W_TT_REJECT0 + WORD_W'(j);
      end
      for (int j = 0; j < NUM_POOL_COUNTERS; j++) begin
        counter_select[C_POOL0+j] = word == W_POOL0 + WORD_W'(j);
      end
      for (int u = 0; u < NUM_TENANTS; u++) begin
        counter_select[C_TENANT0+u] = word == W_TENANT_WITHHELD0 + WORD_W'(u);
      end
      tenant_withheld_hit = word >= W_TENANT_WITHHELD0 &&
                            word < W_TENANT_WITHHELD0 + WORD_W'(MAX_TENANTS);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          counter_select[C_RH_WITHHELD0+s*NUM_RANKS+r] =
              word == W_RH_WITHHELD0 + WORD_W'(s * RANK_SLOTS + r);
        end
        counter_select[C_RAA_LEFT_OUT0+s] = word == W_RAA_LEFT_OUT0 + WORD_W'(s);
      end
      rh_withheld_hit = word >= W_RH_WITHHELD0 && word < W_RH_WITHHELD0 + WORD_W'(KIND_SLOTS);
      counter_select[C_RH_DROPPED] = word == W_RH_DROPPED;
    end
  end

  assign counter_hit = |counter_select || withheld_hit || tenant_withheld_hit || rh_withheld_hit;
  assign tenant_sum_hit = in_counters && addr_q[1:0] == 2'b00 &&
                          (word >= W_TENANT_SUM0 && word < W_TENANT_SUM0 + WORD_W'(MAX_TENANTS));
  assign at_limit_hit = in_counters && addr_q[1:0] == 2'b00 && word == W_TENANT_AT_LIMIT;
  assign readout_hit = in_counters && addr_q[1:0] == 2'b00 &&
                       (word >= W_EST_POWER && word <= W_POOL_STATUS);
  assign hot_banks_hit = in_counters && addr_q[1:0] == 2'b00 &&
                         (word >= W_RH_HOT_BANKS0 && word < W_RH_HOT_BANKS0 + WORD_W'(NUM_SUBCH));
  assign rh_status_hit = in_counters && addr_q[1:0] == 2'b00 && word == W_RH_STATUS;
  assign rh_force_hit = in_counters && addr_q[1:0] == 2'b00 && word == W_RH_FORCE;
  assign log_status_hit = in_log && addr_q[3:0] == REG_LOG_STATUS[3:0];
  assign log_index_hit = in_log && addr_q[3:0] == REG_LOG_INDEX[3:0];
  assign log_data_hit = in_log && (addr_q[3:0] == REG_LOG_DATA_LO[3:0] ||
                                   addr_q[3:0] == REG_LOG_DATA_HI[3:0]);
  assign mapped = counter_hit || readout_hit || tenant_sum_hit || at_limit_hit || hot_banks_hit ||
                  rh_status_hit || rh_force_hit || log_status_hit || log_index_hit || log_data_hit;
  assign writable = counter_hit || at_limit_hit || rh_status_hit || log_status_hit || log_index_hit;

  always_comb begin
    for (int b = 0; b < APB_STRB_W; b++) byte_mask[b*8+:8] = {8{strb_q[b]}};
  end

  // COUNTERS
  // A write loads the strobed bytes, and an event of the same cycle adds to the loaded value.
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] count_q;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] count_d;
  logic [NUM_COUNTERS-1:0]            wrap_d;
  logic [NUM_COUNTERS-1:0]            wrapped_q;
  logic                               load;

  assign load = serve && write_q && writable;

  always_comb begin
    for (int j = 0; j < NUM_COUNTERS; j++) begin
      logic [CNT_W-1:0] base;
      base = (load && counter_select[j]) ? (count_q[j] & ~byte_mask) | (wdata_q & byte_mask) :
                                           count_q[j];
      {wrap_d[j], count_d[j]} = {1'b0, base} + (CNT_W + 1)'(increment[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q   <= '0;
      wrapped_q <= '0;
    end else begin
      count_q   <= count_d;
      wrapped_q <= wrap_d;
    end
  end

  // TENANT FLAGS AND SUMS
  // A pulse of reached sets its flag two cycles later, in the cycle its cause reaches INT_STATUS.
  // A write of 1 clears at the end of the serve cycle, and a flag set in that cycle stays set.
  logic [NUM_TENANTS-1:0] reached_q;
  logic [NUM_TENANTS-1:0] at_limit_q;
  logic [NUM_TENANTS-1:0] at_limit_clear;
  logic [NUM_TENANTS-1:0][TENANT_SUM_W-1:0] tenant_sum;

  assign tenant_sum = tenant_if.sum;

  assign at_limit_clear = (load && at_limit_hit) ? NUM_TENANTS'(wdata_q & byte_mask) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reached_q  <= '0;
      at_limit_q <= '0;
    end else begin
      reached_q  <= tenant_if.reached;
      at_limit_q <= (at_limit_q & ~at_limit_clear) | reached_q;
    end
  end

  // STEERING FLAG AND HOT BANKS
  // A RAAMMT rise under steering sets MMT_REACHED two cycles later, as a reached pulse sets its
  // tenant flag. The hot mask is counted per rank as it enters, so only the counts are kept.
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] mmt_event;
  logic                                mmt_seen_q;
  logic                                mmt_reached_q;
  logic                                mmt_clear;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][HOT_COUNT_W-1:0] hot_count;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][HOT_COUNT_W-1:0] hot_count_q;

  assign mmt_event = rh_if.in_force ? ref_if.mmt_reach : '0;
  assign mmt_clear = load && rh_status_hit && strb_q[0] && wdata_q[0];

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        hot_count[s][r] = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          hot_count[s][r] += HOT_COUNT_W'(ref_if.hot[s][r][b]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mmt_seen_q    <= 1'b0;
      mmt_reached_q <= 1'b0;
      hot_count_q   <= '0;
    end else begin
      mmt_seen_q    <= |mmt_event;
      mmt_reached_q <= (mmt_reached_q && !mmt_clear) || mmt_seen_q;
      hot_count_q   <= hot_count;
    end
  end

  // URGENT RISES
  // One copy of the urgent flags serves both the interrupt cause and the event log.
  logic [NUM_RANKS_TOTAL-1:0] urgent_q;
  logic [NUM_RANKS_TOTAL-1:0] urgent_rise;

  always_ff @(posedge clk) begin
    if (!rst_n) urgent_q <= '0;
    else urgent_q <= ref_if.urgent;
  end

  assign urgent_rise = ref_if.urgent & ~urgent_q;

  // EVENT LOG
  logic [ 5:0] log_index_q;
  logic [ 6:0] log_count;
  logic        log_overflow;
  logic [63:0] log_entry;
  logic        log_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) log_index_q <= '0;
    else if (load && log_index_hit && strb_q[0]) log_index_q <= wdata_q[5:0];
  end

  tq_stats_log u_log (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (cand_if.now),
      .commit     (cfg_if.commit),
      .src_switch (telem_if.src_switch),
      .pwr_src    (telem_if.pwr_src),
      .emergency  (therm_if.emergency),
      .step       (therm_if.step),
      .step_change(therm_if.step_change),
      .urgent_rise(urgent_rise),
      .lane       (issue_if.lane),
      .pool_expiry(pool_if.events.expiry),
      .expiry_mw  (pool_if.events.expiry_borrowed),
      .pool_issue (pool_if.events.issue),
      .issue_epoch(pool_if.events.issue_epoch),
      .reached    (tenant_if.reached),
      .tenant_sum (tenant_sum),
      .mmt_reach  (mmt_event),
      .mmt_bank   (ref_if.mmt_bank),
      .clear      (load && log_status_hit && strb_q != '0),
      .read       (stats_bus.req),
      .index      (log_index_q),
      .count      (log_count),
      .overflow   (log_overflow),
      .entry      (log_entry),
      .drop       (log_drop)
  );

  // READ DATA
  // The credit reads in whole picojoules, rounded toward minus infinity
  logic signed [ECREDIT_W-EFRAC_W-1:0] credit_pj;
  logic        [       APB_DATA_W-1:0] read_word;
  logic        [       APB_DATA_W-1:0] rdata_q;
  logic                                error_q;

  assign credit_pj = ecredit_if.level[ECREDIT_W-1:EFRAC_W];

  // Pool readouts, with the undefined bits at 0
  logic [APB_DATA_W-1:0] pool_loan_word;
  logic [APB_DATA_W-1:0] pool_limit_word;
  logic [APB_DATA_W-1:0] pool_status_word;

  always_comb begin
    pool_loan_word          = '0;
    pool_loan_word[12:0]    = pool_if.state.borrowed;
    pool_loan_word[31:16]   = pool_if.state.lent;
    pool_limit_word         = '0;
    pool_limit_word[17:0]   = pool_if.state.limit;
    pool_status_word        = '0;
    pool_status_word[3:0]   = pool_if.state.epoch;
    pool_status_word[4]     = pool_if.state.rejoin;
    pool_status_word[5]     = pool_if.state.drain;
    pool_status_word[28:16] = pool_if.state.claim;
  end

  // Steering readouts
  logic [NUM_SUBCH-1:0][APB_DATA_W-1:0] hot_banks_word;
  logic [APB_DATA_W-1:0]                rh_force_word;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      hot_banks_word[s] = '0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        hot_banks_word[s][r*HOT_FIELD_W+:HOT_COUNT_W] = hot_count_q[s][r];
      end
    end
    rh_force_word                         = '0;
    rh_force_word[RH_GAP_W-1:0]           = rh_if.gap;
    rh_force_word[FORCE_HOT_LSB+:RAA_W]   = rh_if.hot_level;
    rh_force_word[APB_DATA_W-1]           = rh_if.in_force;
  end

  always_comb begin
    read_word = '0;
    for (int j = 0; j < NUM_COUNTERS; j++) begin
      if (counter_select[j]) read_word = count_q[j];
    end
    if (readout_hit) begin
      case (word)
        W_EST_POWER:    read_word = APB_DATA_W'(energy_if.est_mw);
        W_TELEM_POWER:  read_word = APB_DATA_W'(telem_if.pwr_mw);
        W_LOOP_BUDGET:  read_word = APB_DATA_W'(loop_if.budget);
        W_TEMP_FILT:    read_word = {telem_if.temp[1], telem_if.temp[0]};
        W_CREDIT_LEVEL: read_word = APB_DATA_W'(credit_pj);
        W_POOL_LOAN:    read_word = pool_loan_word;
        W_POOL_LIMIT:   read_word = pool_limit_word;
        W_POOL_STATUS:  read_word = pool_status_word;
        default:        read_word = '0;
      endcase
    end
    if (tenant_sum_hit) begin
      for (int u = 0; u < NUM_TENANTS; u++) begin
        if (word == W_TENANT_SUM0 + WORD_W'(u)) read_word = APB_DATA_W'(tenant_sum[u]);
      end
    end
    if (at_limit_hit) read_word = APB_DATA_W'(at_limit_q);
    if (hot_banks_hit) begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (word == W_RH_HOT_BANKS0 + WORD_W'(s)) read_word = hot_banks_word[s];
      end
    end
    if (rh_status_hit) read_word = APB_DATA_W'(mmt_reached_q);
    if (rh_force_hit) read_word = rh_force_word;
    if (log_status_hit) read_word = APB_DATA_W'({log_overflow, 1'b0, log_count});
    if (log_index_hit) read_word = APB_DATA_W'(log_index_q);
    if (log_data_hit) begin
      read_word = addr_q[2] ? log_entry[63:32] : log_entry[31:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (serve) begin
      error_q <= !mapped || (write_q && !writable);
      rdata_q <= (!mapped || write_q) ? '0 : read_word;
    end
  end

  assign stats_bus.ack   = ack_q;
  assign stats_bus.rdata = rdata_q;
  assign stats_bus.error = error_q;

  // INTERRUPT CAUSES
  logic [NUM_INT-1:0] cause_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause_q <= '0;
    end else begin
      cause_q                   <= '0;
      cause_q[INT_FALLBACK]     <= telem_if.fallback;
      cause_q[INT_EMERGENCY]    <= therm_if.emergency_rise;
      cause_q[INT_TELEM_REJECT] <= |{telem_if.pt_reject, telem_if.tt_reject};
      cause_q[INT_THERM_STEP]   <= |therm_if.step_change;
      cause_q[INT_REF_URGENT]   <= |urgent_rise;
      cause_q[INT_STARVE]       <= forced_lanes != '0;
      cause_q[INT_COUNTER_WRAP] <= |wrapped_q;
      cause_q[INT_LOG_OVERFLOW] <= log_drop;
      cause_q[INT_POOL_LEASE]   <= pool_if.events.expiry;
      cause_q[INT_POOL_REGEN]   <= pool_if.events.issue;
      cause_q[INT_TENANT_LIMIT] <= |(tenant_if.reached & cfg_if.cfg.tenant_int_enable);
      cause_q[INT_RH_MMT]       <= |mmt_event;
    end
  end

  assign stats_bus.irq_cause = cause_q;

  // Candidates, most of the configuration and the other refresh outputs belong to other units
  logic unused_inputs;
  assign unused_inputs = ^{cand_if.cand, cfg_if.cfg, cfg_if.bucket_end, cfg_if.window_end,
                           cfg_if.period_end, cfg_if.bucket, ref_if.col_exempt, ref_if.act_block,
                           ref_if.pullin, ref_if.rfm_req, telem_if.pwr_valid, telem_if.temp_valid,
                           telem_if.temp_raw, telem_if.temp_lost, energy_if.est_valid,
                           energy_if.est_cmd_mw, therm_if.pd_req, loop_if.safe, loop_if.update,
                           loop_if.in_force, ecredit_if.in_force, ecredit_if.refill,
                           ecredit_if.level[EFRAC_W-1:0], issue_if.stalled, issue_if.offered,
                           issue_if.charged, issue_if.credit_out, issue_if.other_out,
                           issue_if.split_out, issue_if.split_clear, issue_if.hot_pass};

endmodule
