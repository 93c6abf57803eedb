// Limit combiner: minimum over the static, bandwidth and thermal sources, limit ramps and clamp.
module tq_cap_combine
  import tq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          tq_cfg_if.unit   cfg_if,
          tq_therm_if.unit therm_if,
          tq_limit_if.loop limit_if
);

  // Every limit sits in one flat list, rates zero-extended, so the ramp logic is shared.
  localparam int unsigned LIMIT_W = ACT_LIMIT_W;
  localparam int unsigned EMER_W = LIMIT_W + 3;
  localparam int unsigned SUBCH_BASE = NUM_RANKS_TOTAL;
  localparam int unsigned CHAN_INDEX = SUBCH_BASE + NUM_SUBCH;
  localparam int unsigned RD_BASE = CHAN_INDEX + 1;
  localparam int unsigned WR_BASE = RD_BASE + NUM_SUBCH;
  localparam int unsigned NUM_LIMITS = WR_BASE + NUM_SUBCH;

  localparam int unsigned WINDOW_SHIFT = $clog2(NUM_BUCKETS);
  localparam int unsigned THERM_INDEX_W = $clog2(THERM_STEPS);

  localparam logic [LIMIT_W-1:0] RESET_WINDOW =
      LIMIT_W'(tq_csr_pkg::CFG_RESET.bucket_len) << WINDOW_SHIFT;

  function automatic logic [LIMIT_W-1:0] lower(logic [LIMIT_W-1:0] a, logic [LIMIT_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // CEILINGS, STEPS AND EMERGENCY VALUES
  logic [LIMIT_W-1:0] window;
  logic [NUM_LIMITS-1:0][LIMIT_W-1:0] ceiling;
  logic [NUM_LIMITS-1:0][LIMIT_W-1:0] ramp_step;
  logic [NUM_LIMITS-1:0][EMER_W-1:0] emer_value;

  assign window = LIMIT_W'(cfg_if.cfg.bucket_len) << WINDOW_SHIFT;

  always_comb begin
    for (int i = 0; i < NUM_LIMITS; i++) begin
      if (i < SUBCH_BASE) begin
        ceiling[i]    = window;
        ramp_step[i]  = cfg_if.cfg.ramp_act;
        emer_value[i] = EMER_W'(cfg_if.cfg.emer_act_limit);
      end else if (i < CHAN_INDEX) begin
        ceiling[i]    = window << 1;
        ramp_step[i]  = cfg_if.cfg.ramp_act;
        emer_value[i] = EMER_W'(cfg_if.cfg.emer_act_limit) << 2;
      end else if (i == CHAN_INDEX) begin
        ceiling[i]    = window << 2;
        ramp_step[i]  = cfg_if.cfg.ramp_act;
        emer_value[i] = EMER_W'(cfg_if.cfg.emer_act_limit) << 3;
      end else if (i < WR_BASE) begin
        ceiling[i]    = LIMIT_W'(RATE_FULL);
        ramp_step[i]  = LIMIT_W'(cfg_if.cfg.ramp_rate);
        emer_value[i] = EMER_W'(cfg_if.cfg.emer_rd_rate);
      end else begin
        ceiling[i]    = LIMIT_W'(RATE_FULL);
        ramp_step[i]  = LIMIT_W'(cfg_if.cfg.ramp_rate);
        emer_value[i] = EMER_W'(cfg_if.cfg.emer_wr_rate);
      end
    end
  end

  // THERMAL LIMITS PER DIMM
  logic [NUM_DIMMS-1:0][LIMIT_W-1:0] therm_act;
  logic [NUM_DIMMS-1:0][LIMIT_W-1:0] therm_rd;
  logic [NUM_DIMMS-1:0][LIMIT_W-1:0] therm_wr;

  always_comb begin
    for (int d = 0; d < NUM_DIMMS; d++) begin
      logic [THERM_INDEX_W-1:0] index;
      logic                     on;
      // Steps above 4 cannot come from the thermal unit, and are read as step 4.
      index = (therm_if.step[d] > STEP_W'(THERM_STEPS)) ? THERM_INDEX_W'(THERM_STEPS - 1) :
              THERM_INDEX_W'(therm_if.step[d] - 1'b1);
      on = cfg_if.cfg.mode[MODE_THERMAL] && therm_if.step[d] != '0;
      therm_act[d] = on ? cfg_if.cfg.therm_act_limit[index] : window;
      therm_rd[d] = on ? LIMIT_W'(cfg_if.cfg.therm_rd_rate[index]) : LIMIT_W'(RATE_FULL);
      therm_wr[d] = on ? LIMIT_W'(cfg_if.cfg.therm_wr_rate[index]) : LIMIT_W'(RATE_FULL);
    end
  end

  // TARGETS
  // Each source gives a value for every limit, its ceiling when disabled.
  logic [NUM_LIMITS-1:0][LIMIT_W-1:0] static_value;
  logic [NUM_LIMITS-1:0][LIMIT_W-1:0] therm_value;
  logic [NUM_LIMITS-1:0][LIMIT_W-1:0] target;
  logic [NUM_LIMITS-1:0][LIMIT_W-1:0] target_q;

  always_comb begin
    logic budget_on;
    logic bandwidth_on;
    budget_on    = cfg_if.cfg.mode[MODE_BUDGET];
    bandwidth_on = cfg_if.cfg.mode[MODE_BWCAP];

    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        static_value[s*NUM_RANKS+r] = budget_on ? cfg_if.cfg.rank_act_limit[s][r] : window;
        therm_value[s*NUM_RANKS+r]  = therm_act[r/RANKS_PER_DIMM];
      end
      static_value[SUBCH_BASE+s] = budget_on ? cfg_if.cfg.subch_act_limit[s] : window << 1;
      therm_value[SUBCH_BASE+s] = window << 1;
      static_value[RD_BASE+s] = bandwidth_on ? LIMIT_W'(cfg_if.cfg.rd_rate[s]) :
                                LIMIT_W'(RATE_FULL);
      therm_value[RD_BASE+s] = lower(therm_rd[0], therm_rd[1]);
      static_value[WR_BASE+s] = bandwidth_on ? LIMIT_W'(cfg_if.cfg.wr_rate[s]) :
                                LIMIT_W'(RATE_FULL);
      therm_value[WR_BASE+s] = lower(therm_wr[0], therm_wr[1]);
    end
    static_value[CHAN_INDEX] = budget_on ? cfg_if.cfg.chan_act_limit : window << 2;
    therm_value[CHAN_INDEX]  = window << 2;

    for (int i = 0; i < NUM_LIMITS; i++) begin
      target[i] = lower(lower(ceiling[i], static_value[i]), therm_value[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_LIMITS; i++) target_q[i] <= ceiling_at_reset(i);
    end else begin
      target_q <= target;
    end
  end

  // RAMPED LIMITS
  logic [NUM_LIMITS-1:0][LIMIT_W-1:0] limit_q;
  logic [NUM_LIMITS-1:0][LIMIT_W-1:0] limit_next;

  // The ceiling and emergency cap is formed beside the ramp add, so one compare follows it.
  always_comb begin
    for (int i = 0; i < NUM_LIMITS; i++) begin
      logic [  LIMIT_W:0] raised;
      logic [LIMIT_W-1:0] value;
      logic [LIMIT_W-1:0] cap;
      cap = ceiling[i];
      if (therm_if.emergency && emer_value[i] < EMER_W'(cap)) cap = LIMIT_W'(emer_value[i]);
      raised = {1'b0, limit_q[i]} + {1'b0, ramp_step[i]};
      if (target_q[i] <= limit_q[i]) value = target_q[i];
      else if (cfg_if.bucket_end)
        value = (raised < {1'b0, target_q[i]}) ? raised[LIMIT_W-1:0] : target_q[i];
      else value = limit_q[i];
      limit_next[i] = lower(value, cap);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_LIMITS; i++) limit_q[i] <= ceiling_at_reset(i);
    end else begin
      limit_q <= limit_next;
    end
  end

  function automatic logic [LIMIT_W-1:0] ceiling_at_reset(int unsigned i);
    if (i < SUBCH_BASE) return RESET_WINDOW;
    if (i < CHAN_INDEX) return RESET_WINDOW << 1;
    if (i == CHAN_INDEX) return RESET_WINDOW << 2;
    return LIMIT_W'(RATE_FULL);
  endfunction

  // OUTPUTS
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_out
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      assign limit_if.rank_act_limit[s][r] = limit_q[s*NUM_RANKS+r];
    end
    assign limit_if.subch_act_limit[s] = limit_q[SUBCH_BASE+s];
    assign limit_if.rd_rate[s] = limit_q[RD_BASE+s][RATE_W-1:0];
    assign limit_if.wr_rate[s] = limit_q[WR_BASE+s][RATE_W-1:0];
  end
  assign limit_if.chan_act_limit = limit_q[CHAN_INDEX];

endmodule
