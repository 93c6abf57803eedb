// Taps on the energy credit and the power loop for the measurement prints of the power tests.
module tq_credit_probe
  import tq_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      in_force,
    input logic        [EREFILL_W-1:0]               refill,
    input logic signed [ECREDIT_W+1:0]               over_cap,
    input logic        [NUM_SUBCH-1:0][NUM_CAND-1:0] credit_out,
    input logic        [NUM_SUBCH-1:0][NUM_CAND-1:0] other_out
);

  // A capped update drops what lies above the depth, in 1/16 pJ
  always_ff @(posedge clk) begin
    if (rst_n) begin
      tq_pwr_env_pkg::probe_credit_out += $countones(credit_out);
      tq_pwr_env_pkg::probe_credit_only += $countones(credit_out & ~other_out);
      tq_pwr_env_pkg::probe_other_out += $countones(other_out);
    end
    if (rst_n && in_force) begin
      tq_pwr_env_pkg::probe_force_cycles++;
      tq_pwr_env_pkg::probe_refill += longint'(refill);
      if (!over_cap[ECREDIT_W+1]) begin
        tq_pwr_env_pkg::probe_depth_cycles++;
        tq_pwr_env_pkg::probe_lost += longint'(over_cap);
      end
    end
  end

endmodule

module tq_loop_probe
  import tq_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                finish,
    input pwr_src_e            source,
    input pwr_src_e            pwr_src,
    input logic     [MW_W-1:0] measured,
    input logic     [MW_W-1:0] setpoint,
    input logic                freeze,
    input logic     [MW_W-1:0] budget,
    input logic                est_valid,
    input logic     [MW_W-1:0] est_mw,
    input logic     [MW_W-1:0] est_cmd_mw
);

  longint cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) cycles <= 0;
    else cycles <= cycles + 1;
  end

  // Steps and estimates in the order they finish
  always_ff @(posedge clk) begin
    if (rst_n && finish && source != SRC_NONE) begin
      tq_pwr_env_pkg::probe_steps.push_back('{int'(measured), int'(setpoint), freeze, int'(budget),
                                            int'(est_mw), int'(est_cmd_mw), cycles + 1});
    end
    if (rst_n && est_valid) tq_pwr_env_pkg::probe_est_cycles.push_back(cycles + 1);
    if (rst_n) tq_pwr_env_pkg::probe_source = int'(pwr_src);
  end

endmodule

bind tq_energy_credit tq_credit_probe u_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_force  (ecredit_if.in_force),
    .refill    (ecredit_if.refill),
    .over_cap  (over_cap),
    .credit_out(issue_if.credit_out),
    .other_out (issue_if.other_out)
);

bind tq_cap_pi tq_loop_probe u_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .finish    (finish),
    .source    (step_source_q),
    .pwr_src   (telem_if.pwr_src),
    .measured  (measured_q),
    .setpoint  (setpoint_next_q),
    .freeze    (freeze_q),
    .budget    (output_budget[BUDGET_W-1:GUARD_W]),
    .est_valid (energy_if.est_valid),
    .est_mw    (energy_if.est_mw),
    .est_cmd_mw(energy_if.est_cmd_mw)
);
