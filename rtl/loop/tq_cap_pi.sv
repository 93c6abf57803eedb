// PI controller of the command-power budget, stepped once per estimation period on the mean power.
module tq_cap_pi
  import tq_pkg::*;
  import tq_cap_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
           tq_cfg_if.unit                   cfg_if,
           tq_telem_if.unit                 telem_if,
           tq_energy_if.unit                energy_if,
    input  logic                            mean_usable,
    input  logic             [    MW_W-1:0] mean_mw,
    input  logic             [ EHELD_W-1:0] credit_held,   // leave-outs only the credit refused
    input  logic                            entry,         // first cycle with the power cap on
    input  logic             [BUDGET_W-1:0] applied,
    input  logic             [BUDGET_W-1:0] applied_next,
    input  logic             [    MW_W-1:0] pool_limit,    // effective limit from the pool
    input  logic                            pool_in_use,
    input  logic                            pool_rejoin,
    output logic             [    MW_W-1:0] meas_mw,       // measurement of the last step
    output logic                            meas_valid,
    output logic                            meas_bound,    // the credit withheld in that period
    output logic             [BUDGET_W-1:0] request,
    output logic                            safe,
    output logic                            update,
    output logic                            mult_valid,
    output logic             [MULT_A_W-1:0] mult_a,
    output logic             [MULT_B_W-1:0] mult_b,
    output mult_tag_e                       mult_tag,
    input  logic             [  PROD_W-1:0] mult_product
);

  localparam int unsigned ERROR_W = MW_W + 1;
  localparam int unsigned TERM_W = SHORT_PROD_W + 1;
  localparam int unsigned SUM_W = TERM_W + 3;

  typedef enum logic [2:0] {
    PH_IDLE     = 3'd0,
    PH_ERROR    = 3'd1,
    PH_ISSUE_KP = 3'd2,
    PH_ISSUE_KI = 3'd3,
    PH_TAKE_KP  = 3'd4,
    PH_TAKE_KI  = 3'd5,
    PH_OUTPUT   = 3'd6
  } phase_e;

  logic power_on;
  logic no_source;

  assign power_on  = cfg_if.cfg.mode[MODE_PWRCAP];
  assign no_source = telem_if.pwr_src == SRC_NONE;

  // STEP START
  // A source switch drops the step in progress, so the new source is used at once.
  phase_e phase_q;
  logic   pending_q;
  logic   start;
  logic   finish;

  assign start  = power_on && (telem_if.src_switch ||
                               ((energy_if.est_valid || pending_q) && phase_q == PH_IDLE));
  assign finish = power_on && phase_q == PH_OUTPUT && !start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q   <= PH_IDLE;
      pending_q <= 1'b0;
    end else begin
      pending_q <= power_on && !start && (pending_q || energy_if.est_valid);
      if (!power_on) phase_q <= PH_IDLE;
      else if (start) phase_q <= PH_ERROR;
      else if (phase_q == PH_OUTPUT) phase_q <= PH_IDLE;
      else if (phase_q != PH_IDLE) phase_q <= phase_e'(phase_q + 1'b1);
    end
  end

  // SETPOINT RAMP
  // The limit is the pool's effective limit. While the pool is in use a setpoint above it drops
  // to it at once, so a lend, an expiry or a recall is not overrun for several periods.
  logic [MW_W-1:0] setpoint_q;
  logic [MW_W-1:0] setpoint;
  logic [MW_W-1:0] setpoint_moved;
  logic [  MW_W:0] setpoint_up;
  logic [MW_W-1:0] limit_mw;
  logic [MW_W-1:0] step_mw;
  logic            rejoin_q;
  logic            rejoin_track;
  logic            limit_track;

  assign limit_mw = pool_limit;
  assign step_mw  = cfg_if.cfg.setpoint_step;

  // Rejoin and the cycle it falls in
  always_ff @(posedge clk) begin
    if (!rst_n) rejoin_q <= 1'b0;
    else rejoin_q <= pool_rejoin;
  end

  assign rejoin_track = pool_rejoin || rejoin_q;

  // A commit can turn the cap on and change PWR_LIMIT in one cycle, so the entry cycle still
  // tracks the limit, and a step that starts in it ramps from the new one.
  assign limit_track = !power_on || entry;

  always_comb begin
    if (rejoin_track) setpoint = limit_mw;
    else if (limit_track) setpoint = cfg_if.cfg.pwr_limit;
    else setpoint = setpoint_q;
  end

  always_comb begin
    setpoint_up = {1'b0, setpoint} + {1'b0, step_mw};
    if (setpoint < limit_mw)
      setpoint_moved = (setpoint_up > {1'b0, limit_mw}) ? limit_mw : setpoint_up[MW_W-1:0];
    else if (!pool_in_use && setpoint - limit_mw > step_mw) setpoint_moved = setpoint - step_mw;
    else setpoint_moved = limit_mw;
  end

  // WITHHOLD COUNT PER PERIOD
  // Counted in every mode, and kept across a source switch, so a step always finds the count of
  // the last completed period.
  logic [HELD_SUM_W-1:0] credit_sum_q;
  logic [HELD_SUM_W-1:0] credit_sum;
  logic [HELD_SUM_W-1:0] credit_total_q;

  assign credit_sum = held_add(credit_sum_q, credit_held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_sum_q   <= '0;
      credit_total_q <= '0;
    end else if (cfg_if.period_end) begin
      credit_sum_q   <= '0;
      credit_total_q <= credit_sum;
    end else begin
      credit_sum_q <= credit_sum;
    end
  end

  function automatic logic [HELD_SUM_W-1:0] held_add(logic [HELD_SUM_W-1:0] total,
                                                     logic [EHELD_W-1:0] count);
    logic [HELD_SUM_W:0] raw;
    raw = (HELD_SUM_W + 1)'(total) + (HELD_SUM_W + 1)'(count);
    return raw[HELD_SUM_W] ? '1 : raw[HELD_SUM_W-1:0];
  endfunction

  // SAMPLE AT START
  // A switch step and a period without a usable mean take the estimator's last completed period.
  pwr_src_e            step_source_q;
  logic                mean_taken;
  logic     [MW_W-1:0] measured_q;
  logic     [MW_W-1:0] setpoint_next_q;
  logic                step_track_q;
  logic                freeze_q;
  logic                bound_q;

  always_ff @(posedge clk) begin
    if (!rst_n) step_source_q <= SRC_NONE;
    else if (start) step_source_q <= telem_if.pwr_src;
  end

  // PERIOD NOT YET INTEGRATED
  // Only the first step on a source after an estimator pulse adds its integral term. A switch step
  // that follows measures the same period again, and a second integral term on it would move the
  // budget twice for one error. A dropped step hands its period on to the step that drops it.
  logic fresh_q;
  logic step_fresh_q;
  logic fresh;

  assign fresh = energy_if.est_valid || fresh_q || (phase_q != PH_IDLE && step_fresh_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q      <= 1'b1;
      step_fresh_q <= 1'b0;
    end else if (!power_on) begin
      fresh_q      <= 1'b1;
      step_fresh_q <= 1'b0;
    end else if (start) begin
      fresh_q      <= no_source && fresh;
      step_fresh_q <= fresh;
    end else begin
      fresh_q <= fresh_q || energy_if.est_valid;
    end
  end

  assign mean_taken = telem_if.pwr_src == SRC_TELEM && mean_usable && !telem_if.src_switch;

  // ESTIMATOR OFFSET
  // Every step on a period mean keeps the mean less the estimate of the same period, and a step
  // on the estimate adds it back, so a brief loss of telemetry does not move the budget by the
  // error of the weights.
  localparam int unsigned OFFSET_W = MW_W + 1;
  localparam logic signed [OFFSET_W:0] MW_CEIL = (OFFSET_W + 1)'(2 ** MW_W - 1);

  logic signed [OFFSET_W-1:0] offset_q;
  logic signed [  OFFSET_W:0] est_offset;
  logic        [    MW_W-1:0] est_corrected;

  assign est_offset = $signed({2'b00, energy_if.est_mw}) + (OFFSET_W + 1)'(offset_q);

  always_comb begin
    if (est_offset < 0) est_corrected = '0;
    else if (est_offset > MW_CEIL) est_corrected = '1;
    else est_corrected = est_offset[MW_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !power_on) offset_q <= '0;
    else if (start && mean_taken) offset_q <= $signed({1'b0, mean_mw}) - $signed({1'b0, energy_if.est_mw});
  end

  always_ff @(posedge clk) begin
    if (start) begin
      measured_q      <= mean_taken ? mean_mw : est_corrected;
      setpoint_next_q <= setpoint_moved;
      step_track_q    <= rejoin_track;
      freeze_q        <= credit_total_q == '0;
      bound_q         <= credit_total_q != '0;
    end
  end

  // ERROR
  logic [ERROR_W-1:0] error;
  logic [   MW_W-1:0] error_mag_q;
  logic               error_neg_q;

  assign error = {1'b0, setpoint_next_q} - {1'b0, measured_q};

  always_ff @(posedge clk) begin
    if (phase_q == PH_ERROR) begin
      error_neg_q <= error[ERROR_W-1];
      error_mag_q <= error[ERROR_W-1] ? MW_W'(-error) : error[MW_W-1:0];
    end
  end

  // GAIN MULTIPLIES
  assign mult_valid = (phase_q == PH_ISSUE_KP || phase_q == PH_ISSUE_KI) &&
                      step_source_q != SRC_NONE && power_on && !telem_if.src_switch;
  assign mult_a = (phase_q == PH_ISSUE_KP) ? cfg_if.cfg.kp : cfg_if.cfg.ki;
  assign mult_b = MULT_B_W'(error_mag_q);
  assign mult_tag = (phase_q == PH_ISSUE_KP) ? TAG_KP : TAG_KI;

  // PROPORTIONAL AND INTEGRAL TERMS
  logic        [SHORT_PROD_W-1:0] gain_product;
  logic signed [      TERM_W-1:0] term;
  logic signed [      TERM_W-1:0] integ_step;
  logic signed [      TERM_W-1:0] prop_q;
  logic signed [      TERM_W-1:0] prop_last_q;
  logic signed [       SUM_W-1:0] integ_q;
  logic signed [       SUM_W-1:0] sum;
  logic signed [       SUM_W-1:0] floor_budget;
  logic signed [       SUM_W-1:0] ceil_budget;
  logic        [    BUDGET_W-1:0] output_budget;
  logic        [    BUDGET_W-1:0] output_q;

  assign gain_product = mult_product[SHORT_PROD_W-1:0];
  assign term = error_neg_q ? -$signed({1'b0, gain_product}) : $signed({1'b0, gain_product});

  // A frozen step drops a rising integral term and keeps a falling one.
  assign integ_step = (!step_fresh_q || (freeze_q && !error_neg_q)) ? '0 : term;

  always_ff @(posedge clk) begin
    if (phase_q == PH_TAKE_KP) prop_q <= term;
    if (phase_q == PH_TAKE_KI)
      integ_q <= $signed(SUM_W'(applied)) - SUM_W'(prop_last_q) + SUM_W'(integ_step);
  end

  // OUTPUT SATURATION
  assign sum          = integ_q + SUM_W'(prop_q);
  assign floor_budget = $signed(SUM_W'({cfg_if.cfg.budget_min, GUARD_W'(0)}));
  assign ceil_budget  = $signed(SUM_W'({cfg_if.cfg.budget_max, GUARD_W'(0)}));

  always_comb begin
    if (sum < floor_budget) output_budget = BUDGET_W'(floor_budget);
    else if (sum > ceil_budget) output_budget = BUDGET_W'(ceil_budget);
    else output_budget = BUDGET_W'(sum);
  end

  // CONTROLLER STATE
  // Outside a running loop the output follows the applied budget, so entry is bumpless.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_q    <= BUDGET_FULL;
      prop_last_q <= '0;
      setpoint_q  <= tq_csr_pkg::CFG_RESET.pwr_limit;
    end else begin
      if (!power_on || no_source || entry) begin
        output_q    <= applied_next;
        prop_last_q <= '0;
      end else if (finish && step_source_q != SRC_NONE) begin
        output_q    <= output_budget;
        prop_last_q <= prop_q;
      end
      // A step that started while the limit was tracked through a rejoin ends on the limit
      if (rejoin_track || limit_track) setpoint_q <= setpoint;
      else if (finish) setpoint_q <= step_track_q ? limit_mw : setpoint_next_q;
    end
  end

  // MEASUREMENT FOR THE POOL
  // Taken at the end of every step on a source, and held between steps.
  logic            measured;
  logic            meas_valid_q;
  logic [MW_W-1:0] meas_mw_q;
  logic            meas_bound_q;

  assign measured = finish && step_source_q != SRC_NONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meas_valid_q <= 1'b0;
      meas_mw_q    <= '0;
      meas_bound_q <= 1'b0;
    end else begin
      if (!power_on) meas_valid_q <= 1'b0;
      else if (measured) meas_valid_q <= 1'b1;
      if (measured) begin
        meas_mw_q    <= measured_q;
        meas_bound_q <= bound_q;
      end
    end
  end

  assign meas_mw    = meas_mw_q;
  assign meas_valid = meas_valid_q;
  assign meas_bound = meas_bound_q;

  // REQUEST, SAFE LEVEL AND UPDATE PULSE
  logic safe_q;
  logic finished_q;
  logic update_q;

  always_comb begin
    if (!power_on) request = BUDGET_FULL;
    else if (no_source) request = {cfg_if.cfg.safe_budget, GUARD_W'(0)};
    else request = output_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      safe_q     <= 1'b0;
      finished_q <= 1'b0;
      update_q   <= 1'b0;
    end else begin
      safe_q     <= power_on && no_source;
      finished_q <= finish;
      update_q   <= power_on && finished_q;
    end
  end

  // Gain products fit the short width, and wide products belong to the period mean
  logic unused_product;
  assign unused_product = ^mult_product[PROD_W-1:SHORT_PROD_W];

  assign safe = safe_q;
  assign update = update_q;

endmodule
