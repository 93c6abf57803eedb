// Power loop unit: period mean, PI budget controller, credit refill and limit combiner.
module tq_cap_loop
  import tq_pkg::*;
  import tq_cap_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tq_cfg_if.unit cfg_if,
    tq_telem_if.unit telem_if,
    tq_energy_if.unit energy_if,
    tq_therm_if.unit therm_if,
    tq_limit_if.loop limit_if,
    tq_ecredit_if.loop ecredit_if,
    tq_loop_if.loop loop_if,
    tq_pool_if.loop pool_if
);

  // PERIOD MEAN
  logic                     mean_valid;
  logic      [MULT_A_W-1:0] mean_a;
  logic      [MULT_B_W-1:0] mean_b;
  mult_tag_e                mean_tag;
  logic                     mean_usable;
  logic      [    MW_W-1:0] mean_mw;
  logic      [  PROD_W-1:0] product;
  mult_tag_e                product_tag;
  logic                     product_valid;

  tq_cap_mean u_mean (
      .clk          (clk),
      .rst_n        (rst_n),
      .period_end   (cfg_if.period_end),
      .est_recip    (cfg_if.cfg.est_recip),
      .pwr_raw      (telem_if.pwr_raw),
      .src_switch   (telem_if.src_switch),
      .mult_valid   (mean_valid),
      .mult_a       (mean_a),
      .mult_b       (mean_b),
      .mult_tag     (mean_tag),
      .product_valid(product_valid),
      .product      (product),
      .product_tag  (product_tag),
      .mean_usable  (mean_usable),
      .mean_mw      (mean_mw)
  );

  // CONTROLLER
  logic      [BUDGET_W-1:0] request;
  logic      [BUDGET_W-1:0] applied;
  logic      [BUDGET_W-1:0] applied_next;
  logic                     entry;
  logic                     pi_valid;
  logic      [MULT_A_W-1:0] pi_a;
  logic      [MULT_B_W-1:0] pi_b;
  mult_tag_e                pi_tag;

  tq_cap_pi u_pi (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if),
      .telem_if    (telem_if),
      .energy_if   (energy_if),
      .mean_usable (mean_usable),
      .mean_mw     (mean_mw),
      .credit_held (ecredit_if.credit_held),
      .entry       (entry),
      .applied     (applied),
      .applied_next(applied_next),
      .pool_limit  (pool_if.limit),
      .pool_in_use (pool_if.in_use),
      .pool_rejoin (pool_if.rejoin),
      .meas_mw     (pool_if.meas_mw),
      .meas_valid  (pool_if.meas_valid),
      .meas_bound  (pool_if.bound),
      .request     (request),
      .safe        (loop_if.safe),
      .update      (loop_if.update),
      .mult_valid  (pi_valid),
      .mult_a      (pi_a),
      .mult_b      (pi_b),
      .mult_tag    (pi_tag),
      .mult_product(product)
  );

  // APPLIED BUDGET AND REFILL
  logic                      conv_valid;
  logic      [ MULT_A_W-1:0] conv_a;
  logic      [ MULT_B_W-1:0] conv_b;
  mult_tag_e                 conv_tag;
  logic      [EREFILL_W-1:0] refill;
  logic                      in_force;

  tq_cap_budget u_budget (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if),
      .est_cmd_mw  (energy_if.est_cmd_mw),
      .request     (request),
      .applied     (applied),
      .applied_next(applied_next),
      .entry       (entry),
      .ctrl_issue  (pi_valid || mean_valid),
      .conv_valid  (conv_valid),
      .conv_a      (conv_a),
      .conv_b      (conv_b),
      .conv_tag    (conv_tag),
      .mult_valid  (product_valid),
      .mult_product(product),
      .mult_tag    (product_tag),
      .refill      (refill),
      .in_force    (in_force)
  );

  // COMBINER
  tq_cap_combine u_combine (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_if  (cfg_if),
      .therm_if(therm_if),
      .limit_if(limit_if)
  );

  // SHARED MULTIPLIER
  // The controller's gain and mean passes never meet, and the refill conversion waits for a free
  // cycle.
  logic                     mult_valid;
  logic      [MULT_A_W-1:0] mult_a;
  logic      [MULT_B_W-1:0] mult_b;
  mult_tag_e                mult_tag;
  logic      [   TAG_W-1:0] product_kind;

  always_comb begin
    mult_valid = pi_valid || mean_valid || conv_valid;
    if (pi_valid) begin
      mult_a   = pi_a;
      mult_b   = pi_b;
      mult_tag = pi_tag;
    end else if (mean_valid) begin
      mult_a   = mean_a;
      mult_b   = mean_b;
      mult_tag = mean_tag;
    end else begin
      mult_a   = conv_a;
      mult_b   = conv_b;
      mult_tag = conv_tag;
    end
  end

  tq_mult #(
      .A_W  (MULT_A_W),
      .B_W  (MULT_B_W),
      .TAG_W(TAG_W)
  ) u_mult (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mult_valid),
      .a        (mult_a),
      .b        (mult_b),
      .in_tag   (mult_tag),
      .out_valid(product_valid),
      .product  (product),
      .out_tag  (product_kind)
  );

  assign product_tag         = mult_tag_e'(product_kind);

  // OUTPUTS
  assign loop_if.budget      = applied[BUDGET_W-1:GUARD_W];
  assign loop_if.in_force    = in_force;
  assign ecredit_if.in_force = in_force;
  assign ecredit_if.refill   = refill;

endmodule
