`include "tq_tb_idle.svh"

  // INPUTS AT REST
  task automatic idle_inputs(bit credit_permit);
    cfg_if.commit = 1'b0;
    cfg_if.bucket_end = 1'b0;
    cfg_if.window_end = 1'b0;
    cfg_if.period_end = 1'b0;
    cfg_if.bucket = '0;
    `TQ_TB_IDLE_TELEM(telem_if)
    energy_if.est_valid = 1'b0;
    energy_if.est_mw = '0;
    energy_if.est_cmd_mw = '0;
    ecredit_if.credit_held = '0;
    ecredit_if.permit = credit_permit;
    ecredit_if.level = '0;
    `TQ_TB_IDLE_THERM(therm_if)
  endtask
