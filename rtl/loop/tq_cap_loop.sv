// Power loop unit: period mean, PI controller and limit combiner on one shared multiplier.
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
    tq_loop_if.loop loop_if
);

  // PERIOD MEAN
  logic                     mean_valid;
  logic      [MULT_A_W-1:0] mean_a;
  logic      [MULT_B_W-1:0] mean_b;
  mult_tag_t                mean_tag;
  logic                     mean_usable;
  logic      [    MW_W-1:0] mean_mw;
  logic      [  PROD_W-1:0] product;
  mult_tag_t                product_tag;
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
  logic      [  FINE_W-1:0] request;
  logic      [  FINE_W-1:0] applied;
  logic      [  FINE_W-1:0] applied_next;
  logic                     pi_valid;
  logic      [MULT_A_W-1:0] pi_a;
  logic      [MULT_B_W-1:0] pi_b;
  mult_tag_t                pi_tag;

  tq_cap_pi u_pi (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if),
      .telem_if    (telem_if),
      .energy_if   (energy_if),
      .mean_usable (mean_usable),
      .mean_mw     (mean_mw),
      .applied     (applied),
      .applied_next(applied_next),
      .request     (request),
      .safe        (loop_if.safe),
      .update      (loop_if.update),
      .mult_valid  (pi_valid),
      .mult_a      (pi_a),
      .mult_b      (pi_b),
      .mult_tag    (pi_tag),
      .mult_product(product)
  );

  // COMBINER
  logic                     scale_valid;
  logic      [MULT_A_W-1:0] scale_a;
  logic      [MULT_B_W-1:0] scale_b;
  mult_tag_t                scale_tag;

  tq_cap_combine u_combine (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_if      (cfg_if),
      .therm_if    (therm_if),
      .limit_if    (limit_if),
      .request     (request),
      .applied     (applied),
      .applied_next(applied_next),
      .ctrl_issue  (pi_valid || mean_valid),
      .scale_valid (scale_valid),
      .scale_a     (scale_a),
      .scale_b     (scale_b),
      .scale_tag   (scale_tag),
      .mult_valid  (product_valid),
      .mult_product(product),
      .mult_tag    (product_tag)
  );

  // SHARED MULTIPLIER
  // The controller's gain and mean passes never meet, and the combiner waits for a free cycle.
  logic                     mult_valid;
  logic      [MULT_A_W-1:0] mult_a;
  logic      [MULT_B_W-1:0] mult_b;
  mult_tag_t                mult_tag;

  always_comb begin
    mult_valid = pi_valid || mean_valid || scale_valid;
    if (pi_valid) begin
      mult_a   = pi_a;
      mult_b   = pi_b;
      mult_tag = pi_tag;
    end else if (mean_valid) begin
      mult_a   = mean_a;
      mult_b   = mean_b;
      mult_tag = mean_tag;
    end else begin
      mult_a   = scale_a;
      mult_b   = scale_b;
      mult_tag = scale_tag;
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
      .out_tag  (product_tag)
  );

  assign loop_if.frac = applied[FINE_W-1:GUARD_W];

endmodule
