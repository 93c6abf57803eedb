// Idle values of the block interfaces that a unit testbench drives but does not exercise.
`ifndef TQ_TB_IDLE_SVH
`define TQ_TB_IDLE_SVH

// These are macros rather than package tasks. A write through a virtual interface has the
// simulator watch that member in every evaluation, and the credit bench then ran twice as long.
// Each macro writes every field, so a bench places it ahead of its own drive.

`define TQ_TB_IDLE_CFG(cfg_if) \
  begin \
    cfg_if.cfg        = '0; \
    cfg_if.commit     = 1'b0; \
    cfg_if.bucket_end = 1'b0; \
    cfg_if.window_end = 1'b0; \
    cfg_if.period_end = 1'b0; \
    cfg_if.bucket     = '0; \
  end

`define TQ_TB_IDLE_ISSUE(issue_if) \
  begin \
    issue_if.lane        = '0; \
    issue_if.outcome     = '0; \
    issue_if.stalled     = '0; \
    issue_if.offered     = '0; \
    issue_if.withheld    = '0; \
    issue_if.charged     = '0; \
    issue_if.credit_out  = '0; \
    issue_if.other_out   = '0; \
    issue_if.tenant_out  = '0; \
    issue_if.split_out   = '0; \
    issue_if.split_clear = '0; \
    issue_if.hot_pass    = '0; \
    issue_if.steered     = '0; \
  end

`define TQ_TB_IDLE_TELEM(telem_if) \
  begin \
    telem_if.pwr_valid  = 1'b0; \
    telem_if.pwr_mw     = '0; \
    telem_if.pwr_raw    = '0; \
    telem_if.pwr_src    = tq_pkg::SRC_NONE; \
    telem_if.src_switch = 1'b0; \
    telem_if.temp_valid = '0; \
    telem_if.temp       = '0; \
    telem_if.temp_raw   = '0; \
    telem_if.temp_lost  = '0; \
    telem_if.pt_reject  = '0; \
    telem_if.tt_reject  = '0; \
    telem_if.fallback   = 1'b0; \
  end

`define TQ_TB_IDLE_THERM(therm_if) \
  begin \
    therm_if.emergency      = 1'b0; \
    therm_if.emergency_rise = 1'b0; \
    therm_if.step           = '0; \
    therm_if.step_change    = '0; \
    therm_if.pd_req         = '0; \
  end

`define TQ_TB_IDLE_REF(ref_if) \
  begin \
    ref_if.col_exempt = '0; \
    ref_if.act_block  = '0; \
    ref_if.pullin     = '0; \
    ref_if.urgent     = '0; \
    ref_if.rfm_req    = '0; \
    ref_if.hot        = '0; \
    ref_if.mmt_reach  = '0; \
    ref_if.mmt_bank   = '0; \
  end

`endif
