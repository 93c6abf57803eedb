// Row-hammer steering: hot-activate buckets per rank and the settings in force.
module tq_rh_steer
  import tq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          tq_cfg_if.unit   cfg_if,
          tq_issue_if.unit issue_if,
          tq_rh_if.steer   rh_if
);

  // PLACEHOLDER: ports only, replaced by the unit
  assign rh_if.permit    = '1;
  assign rh_if.hot_level = cfg_if.cfg.rh_hot;
  assign rh_if.in_force  = 1'b0;
  assign rh_if.gap       = cfg_if.cfg.rh_gap;
  assign rh_if.dropped   = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, cfg_if.cfg, cfg_if.commit, cfg_if.bucket_end,
                           cfg_if.window_end, cfg_if.period_end, cfg_if.bucket, issue_if.lane,
                           issue_if.outcome, issue_if.stalled, issue_if.offered,
                           issue_if.withheld, issue_if.charged, issue_if.credit_out,
                           issue_if.other_out, issue_if.tenant_out, issue_if.split_out,
                           issue_if.split_clear, issue_if.hot_pass, issue_if.steered};

endmodule
