rtl/chk/tq_cmd_tap_chk.sv
rtl/chk/tq_cmd_tap_bind.sv
rtl/chk/tq_faw_track_chk.sv
rtl/chk/tq_faw_track_bind.sv
rtl/chk/tq_gate_chk.sv
rtl/chk/tq_gate_bind.sv
rtl/chk/tq_csr_chk.sv
rtl/chk/tq_csr_bind.sv
rtl/chk/tq_stats_chk.sv
rtl/chk/tq_stats_bind.sv
rtl/chk/tq_ref_guard_chk.sv
rtl/chk/tq_ref_guard_bind.sv
rtl/chk/tq_act_budget_chk.sv
rtl/chk/tq_act_budget_bind.sv
rtl/chk/tq_tenant_chk.sv
rtl/chk/tq_tenant_bind.sv
rtl/chk/tq_cas_limit_chk.sv
rtl/chk/tq_cas_limit_bind.sv
rtl/chk/tq_energy_credit_chk.sv
rtl/chk/tq_energy_credit_bind.sv
rtl/chk/tq_cap_loop_chk.sv
rtl/chk/tq_cap_loop_bind.sv
rtl/chk/tq_telem_chk.sv
rtl/chk/tq_telem_bind.sv
rtl/chk/tq_energy_est_chk.sv
rtl/chk/tq_energy_est_bind.sv
rtl/chk/tq_thermal_chk.sv
rtl/chk/tq_thermal_bind.sv
rtl/chk/tq_pool_chk.sv
rtl/chk/tq_pool_bind.sv
rtl/chk/tq_rh_steer_chk.sv
rtl/chk/tq_rh_steer_bind.sv
rtl/chk/tq_formal_props_faw.sv
rtl/chk/tq_formal_props_faw_bind.sv
rtl/chk/tq_gate_model.sv
rtl/chk/tq_formal_props_gate.sv
rtl/chk/tq_formal_props_gate_bind.sv
rtl/chk/tq_formal_props_ref.sv
rtl/chk/tq_formal_props_ref_bind.sv
rtl/chk/tq_formal_props_pool.sv
rtl/chk/tq_formal_props_pool_bind.sv
rtl/chk/tq_formal_props_tenant.sv
rtl/chk/tq_formal_props_tenant_bind.sv
rtl/chk/tq_formal_props_rh.sv
rtl/chk/tq_formal_props_rh_bind.sv
