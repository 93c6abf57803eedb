rtl/if/tq_budget_if.sv
rtl/if/tq_cand_if.sv
rtl/if/tq_cas_if.sv
rtl/if/tq_cfg_if.sv
rtl/if/tq_ecredit_if.sv
rtl/if/tq_energy_if.sv
rtl/if/tq_faw_if.sv
rtl/if/tq_issue_if.sv
rtl/if/tq_limit_if.sv
rtl/if/tq_loop_if.sv
rtl/if/tq_pool_if.sv
rtl/if/tq_ref_if.sv
rtl/if/tq_regbus_if.sv
rtl/if/tq_rh_if.sv
rtl/if/tq_telem_if.sv
rtl/if/tq_tenant_if.sv
rtl/if/tq_therm_if.sv
