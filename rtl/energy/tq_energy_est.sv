// Power estimate per period from command energies and rank background energy.
module tq_energy_est
  import tq_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          tq_cfg_if.unit      cfg_if,
          tq_issue_if.unit    issue_if,
          tq_energy_if.energy energy_if
);

  localparam int unsigned CYCLE_W = 20;  // 12 terms of 16 bits
  localparam int unsigned ACC_W = 40;  // longest period times the largest cycle

  // ENERGY PER CYCLE
  logic [CYCLE_W-1:0] cycle_energy;
  logic [CYCLE_W-1:0] cycle_cmd_energy;
  logic               cycle_last;

  tq_energy_sum #(
      .CYCLE_W(CYCLE_W)
  ) u_sum (
      .clk             (clk),
      .rst_n           (rst_n),
      .ew_act          (cfg_if.cfg.ew_act),
      .ew_rd           (cfg_if.cfg.ew_rd),
      .ew_wr           (cfg_if.cfg.ew_wr),
      .ew_ref_ab       (cfg_if.cfg.ew_ref_ab),
      .ew_ref_sb       (cfg_if.cfg.ew_ref_sb),
      .bg_active       (cfg_if.cfg.bg_active),
      .bg_pd           (cfg_if.cfg.bg_pd),
      .bg_sr           (cfg_if.cfg.bg_sr),
      .period_end      (cfg_if.period_end),
      .lane            (issue_if.lane),
      .cycle_energy    (cycle_energy),
      .cycle_cmd_energy(cycle_cmd_energy),
      .cycle_last      (cycle_last)
  );

  // PERIOD TOTALS AND CONVERSION
  logic            est_valid;
  logic [MW_W-1:0] est_mw;
  logic [MW_W-1:0] est_cmd_mw;

  tq_energy_conv #(
      .CYCLE_W(CYCLE_W),
      .ACC_W  (ACC_W)
  ) u_conv (
      .clk             (clk),
      .rst_n           (rst_n),
      .est_recip       (cfg_if.cfg.est_recip),
      .period_end      (cfg_if.period_end),
      .cycle_energy    (cycle_energy),
      .cycle_cmd_energy(cycle_cmd_energy),
      .cycle_last      (cycle_last),
      .est_valid       (est_valid),
      .est_mw          (est_mw),
      .est_cmd_mw      (est_cmd_mw)
  );

  // OUTPUTS
  // rst_n also forces them to 0 in the first reset cycle, before the flops have cleared.
  assign energy_if.est_valid  = rst_n && est_valid;
  assign energy_if.est_mw     = rst_n ? est_mw : '0;
  assign energy_if.est_cmd_mw = rst_n ? est_cmd_mw : '0;

endmodule
