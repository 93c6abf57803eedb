// Applied command-power budget with its ramp, the credit refill conversion and the in-force flag.
module tq_cap_budget
  import tq_pkg::*;
  import tq_cap_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
           tq_cfg_if.unit                 cfg_if,
    input  logic          [     MW_W-1:0] est_cmd_mw,
    input  logic          [ BUDGET_W-1:0] request,       // budget asked for by the controller
    output logic          [ BUDGET_W-1:0] applied,
    output logic          [ BUDGET_W-1:0] applied_next,
    output logic                          entry,
    input  logic                          ctrl_issue,    // the controller holds the multiplier
    output logic                          conv_valid,
    output logic          [ MULT_A_W-1:0] conv_a,
    output logic          [ MULT_B_W-1:0] conv_b,
    output mult_tag_e                     conv_tag,
    input  logic                          mult_valid,
    input  logic          [   PROD_W-1:0] mult_product,
    input  mult_tag_e                     mult_tag,
    output logic          [EREFILL_W-1:0] refill,
    output logic                          in_force
);

  localparam int unsigned RAMP_SUM_W = BUDGET_W + 1;
  localparam int unsigned PEAK_SHIFT = 6;  // four passes per cycle in 1/16 pJ

  // ENTRY
  logic power_on;
  logic power_on_q;

  assign power_on = cfg_if.cfg.mode[MODE_PWRCAP];
  assign entry    = power_on && !power_on_q;

  always_ff @(posedge clk) begin
    if (!rst_n) power_on_q <= 1'b0;
    else power_on_q <= power_on;
  end

  // The loop starts from the command power just measured, clipped to the budget limits.
  logic [    MW_W-1:0] entry_mw;
  logic [BUDGET_W-1:0] entry_budget;

  always_comb begin
    if (est_cmd_mw < cfg_if.cfg.budget_min) entry_mw = cfg_if.cfg.budget_min;
    else if (est_cmd_mw > cfg_if.cfg.budget_max) entry_mw = cfg_if.cfg.budget_max;
    else entry_mw = est_cmd_mw;
  end

  assign entry_budget = {entry_mw, GUARD_W'(0)};

  // APPLIED BUDGET
  logic [  BUDGET_W-1:0] applied_q;
  logic [RAMP_SUM_W-1:0] applied_raised;

  assign applied_raised = RAMP_SUM_W'(applied_q) +
                          RAMP_SUM_W'({cfg_if.cfg.budget_step, GUARD_W'(0)});

  always_comb begin
    if (entry) applied_next = (entry_budget < applied_q) ? entry_budget : applied_q;
    else if (request <= applied_q) applied_next = request;
    else if (cfg_if.bucket_end)
      applied_next = (applied_raised < RAMP_SUM_W'(request)) ? BUDGET_W'(applied_raised) : request;
    else applied_next = applied_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) applied_q <= BUDGET_FULL;
    else applied_q <= applied_next;
  end

  assign applied = applied_q;

  // REFILL CONVERSION
  logic [BUDGET_W-1:0] converted_q;

  assign conv_valid = applied_q != converted_q && !ctrl_issue;
  assign conv_a     = MULT_A_W'(REFILL_FACTOR);
  assign conv_b     = MULT_B_W'(applied_q);
  assign conv_tag   = TAG_REFILL;

  always_ff @(posedge clk) begin
    if (!rst_n) converted_q <= BUDGET_FULL;
    else if (conv_valid) converted_q <= applied_q;
  end

  // A budget of at most 0xFFFF000 converts to at most 3,276,750, so the refill needs no clamp.
  logic [EREFILL_W-1:0] refill_q;
  logic                 unused_product;

  assign unused_product = ^{mult_product[PROD_W-1:REFILL_SHIFT+EREFILL_W],
                            mult_product[REFILL_SHIFT-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) refill_q <= REFILL_FULL;
    else if (mult_valid && mult_tag == TAG_REFILL)
      refill_q <= mult_product[REFILL_SHIFT+:EREFILL_W];
  end

  assign refill = refill_q;

  // IN FORCE
  // After the cap is left the credit stays in force until the ramped refill covers the heaviest
  // passes, so the backlog leaves at the ramp. Weights of 51,200 pJ or more put that peak above
  // the full-scale refill, so the peak is limited to it and the credit still leaves force.
  logic [ WEIGHT_W-1:0] heaviest;
  logic [EREFILL_W-1:0] heaviest_peak;
  logic [EREFILL_W-1:0] peak;
  logic                 in_force_q;

  assign heaviest      = heaviest_weight(cfg_if.cfg.ew_act, cfg_if.cfg.ew_rd, cfg_if.cfg.ew_wr);
  assign heaviest_peak = EREFILL_W'(heaviest) << PEAK_SHIFT;
  assign peak          = (heaviest_peak < REFILL_FULL) ? heaviest_peak : REFILL_FULL;

  always_ff @(posedge clk) begin
    if (!rst_n) in_force_q <= 1'b0;
    else in_force_q <= power_on || (in_force_q && refill_q < peak);
  end

  assign in_force = in_force_q;

endmodule
