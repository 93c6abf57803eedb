// Read and write credits per subchannel, normal and emergency, with the next cycle's permits.
module tq_cas_limit
  import tq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          tq_cfg_if.unit   cfg_if,
          tq_issue_if.unit issue_if,
          tq_limit_if.unit limit_if,
          tq_therm_if.unit therm_if,
          tq_cas_if.cas    cas_if
);

  localparam int unsigned CHARGE_W = $clog2(NUM_PASS + 1);
  localparam int unsigned FRACTION_W = 8;  // 256 is one command
  localparam int unsigned DEBT_W = 15;  // commands of debt before the credit saturates
  localparam int unsigned CREDIT_W = DEBT_W + FRACTION_W + 1;

  // CHARGES
  logic [NUM_SUBCH-1:0][CHARGE_W-1:0] rd_charge;
  logic [NUM_SUBCH-1:0][CHARGE_W-1:0] wr_charge;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      rd_charge[s] = '0;
      wr_charge[s] = '0;
      for (int unsigned l = 0; l < NUM_PASS; l++) begin
        rd_charge[s] += CHARGE_W'(issue_if.lane[s][l].valid && issue_if.lane[s][l].cls == CLS_RD);
        wr_charge[s] += CHARGE_W'(issue_if.lane[s][l].valid && issue_if.lane[s][l].cls == CLS_WR);
      end
    end
  end

  // CREDITS
  // An emergency credit keeps its whole debt only while the qualified emergency level is high.
  // Outside emergency it is charged at the normal pace, so it holds at most depth commands of debt.
  // The credit values are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [CREDIT_W-1:0] rd_credit     [NUM_SUBCH];
  logic signed [CREDIT_W-1:0] wr_credit     [NUM_SUBCH];
  logic signed [CREDIT_W-1:0] emer_rd_credit[NUM_SUBCH];
  logic signed [CREDIT_W-1:0] emer_wr_credit[NUM_SUBCH];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    tq_cas_credit #(
        .FRACTION_W(FRACTION_W),
        .DEBT_W    (DEBT_W),
        .CHARGE_W  (CHARGE_W)
    ) u_rd (
        .clk      (clk),
        .rst_n    (rst_n),
        .rate     (limit_if.rd_rate[s]),
        .depth    (cfg_if.cfg.rd_depth[s]),
        .keep_debt(1'b1),
        .charge   (rd_charge[s]),
        .allow    (cas_if.rd_allow[s]),
        .credit   (rd_credit[s])
    );

    tq_cas_credit #(
        .FRACTION_W(FRACTION_W),
        .DEBT_W    (DEBT_W),
        .CHARGE_W  (CHARGE_W)
    ) u_wr (
        .clk      (clk),
        .rst_n    (rst_n),
        .rate     (limit_if.wr_rate[s]),
        .depth    (cfg_if.cfg.wr_depth[s]),
        .keep_debt(1'b1),
        .charge   (wr_charge[s]),
        .allow    (cas_if.wr_allow[s]),
        .credit   (wr_credit[s])
    );

    tq_cas_credit #(
        .FRACTION_W(FRACTION_W),
        .DEBT_W    (DEBT_W),
        .CHARGE_W  (CHARGE_W)
    ) u_emer_rd (
        .clk      (clk),
        .rst_n    (rst_n),
        .rate     (cfg_if.cfg.emer_rd_rate),
        .depth    (cfg_if.cfg.rd_depth[s]),
        .keep_debt(therm_if.emergency),
        .charge   (rd_charge[s]),
        .allow    (cas_if.emer_rd_allow[s]),
        .credit   (emer_rd_credit[s])
    );

    tq_cas_credit #(
        .FRACTION_W(FRACTION_W),
        .DEBT_W    (DEBT_W),
        .CHARGE_W  (CHARGE_W)
    ) u_emer_wr (
        .clk      (clk),
        .rst_n    (rst_n),
        .rate     (cfg_if.cfg.emer_wr_rate),
        .depth    (cfg_if.cfg.wr_depth[s]),
        .keep_debt(therm_if.emergency),
        .charge   (wr_charge[s]),
        .allow    (cas_if.emer_wr_allow[s]),
        .credit   (emer_wr_credit[s])
    );
  end

endmodule
