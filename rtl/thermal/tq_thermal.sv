// Emergency qualification, thermal steps per DIMM and idle-rank power-down requests.
module tq_thermal
  import tq_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          tq_cfg_if.unit      cfg_if,
          tq_telem_if.unit    telem_if,
          tq_issue_if.unit    issue_if,
    input logic               emergency_in,
          tq_therm_if.thermal therm_if
);

  // EMERGENCY
  logic emergency;
  logic emergency_rise;

  tq_therm_emer u_emer (
      .clk         (clk),
      .rst_n       (rst_n),
      .emergency_in(emergency_in),
      .filter      (cfg_if.cfg.emer_filter),
      .level       (emergency),
      .rise        (emergency_rise)
  );

  // STEPS
  logic [NUM_DIMMS-1:0][STEP_W-1:0] step;
  logic [NUM_DIMMS-1:0]             step_change;

  for (genvar d = 0; d < NUM_DIMMS; d++) begin : g_dimm
    tq_therm_step u_step (
        .clk        (clk),
        .rst_n      (rst_n),
        .temp_valid (telem_if.temp_valid[d]),
        .temp       (telem_if.temp[d]),
        .temp_lost  (telem_if.temp_lost[d]),
        .therm_up   (cfg_if.cfg.therm_up),
        .hyst       (cfg_if.cfg.therm_hyst),
        .safe_step  (cfg_if.cfg.therm_safe_step),
        .step       (step[d]),
        .step_change(step_change[d])
    );
  end

  // POWER-DOWN REQUESTS
  logic                                capped;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] pd_req;

  assign capped = cfg_if.cfg.mode[MODE_PWRCAP] || cfg_if.cfg.mode[MODE_THERMAL];

  tq_therm_pd u_pd (
      .clk    (clk),
      .rst_n  (rst_n),
      .capped (capped),
      .pd_idle(cfg_if.cfg.pd_idle),
      .offered(issue_if.offered),
      .lane   (issue_if.lane),
      .pd_req (pd_req)
  );

  // OUTPUTS
  // rst_n also forces them to 0 in the first reset cycle, before the flops have cleared. The
  // emergency level is left out and comes straight from its qualifier flop, because it enters the
  // gate decision early in the cycle and every unit that reads it is in reset then.
  assign therm_if.emergency      = emergency;
  assign therm_if.emergency_rise = rst_n && emergency_rise;
  assign therm_if.step           = rst_n ? step : '0;
  assign therm_if.step_change    = rst_n ? step_change : '0;
  assign therm_if.pd_req         = rst_n ? pd_req : '0;

endmodule
