[tasks]
step
window
reach

[options]
step: mode prove
step: depth 1
window: mode prove
window: depth 1
reach: mode bmc
reach: depth 16
reach: expect fail
timeout 1200

[engines]
smtbmc bitwuzla

[script]
step: read_slang -D TQ_RANKS_PER_SUBCH=2 -D TQ_TENANTS=4 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_faw_if.sv tq_budget_if.sv tq_cas_if.sv tq_ref_if.sv tq_therm_if.sv tq_ecredit_if.sv tq_issue_if.sv tq_limit_if.sv tq_tenant_if.sv tq_cmd_decode.sv tq_cmd_tap.sv tq_act_window.sv tq_act_split.sv tq_act_budget.sv tq_tenant.sv tq_gate_pick.sv tq_gate_hold.sv tq_gate_starve.sv tq_gate.sv tq_formal_cfg.sv tq_formal_tenant.sv --top tq_formal_tenant -G PROOF=0
window: read_slang -D TQ_RANKS_PER_SUBCH=2 -D TQ_TENANTS=4 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_issue_if.sv tq_tenant_if.sv tq_act_window.sv tq_tenant.sv tq_formal_tenant_window.sv --top tq_formal_tenant_window
reach: read_slang -D TQ_RANKS_PER_SUBCH=2 -D TQ_TENANTS=4 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_faw_if.sv tq_budget_if.sv tq_cas_if.sv tq_ref_if.sv tq_therm_if.sv tq_ecredit_if.sv tq_issue_if.sv tq_limit_if.sv tq_tenant_if.sv tq_cmd_decode.sv tq_cmd_tap.sv tq_act_window.sv tq_act_split.sv tq_act_budget.sv tq_tenant.sv tq_gate_pick.sv tq_gate_hold.sv tq_gate_starve.sv tq_gate.sv tq_formal_cfg.sv tq_formal_tenant.sv --top tq_formal_tenant -G PROOF=1 -G MAX_BUCKET_LEN=4
step: prep -top tq_formal_tenant
window: prep -top tq_formal_tenant_window
reach: prep -top tq_formal_tenant

[files]
rtl/pkg/tq_pkg.sv
rtl/csr/tq_csr_pkg.sv
rtl/if/tq_cfg_if.sv
rtl/if/tq_cand_if.sv
rtl/if/tq_faw_if.sv
rtl/if/tq_budget_if.sv
rtl/if/tq_cas_if.sv
rtl/if/tq_ref_if.sv
rtl/if/tq_therm_if.sv
rtl/if/tq_ecredit_if.sv
rtl/if/tq_issue_if.sv
rtl/if/tq_limit_if.sv
rtl/if/tq_tenant_if.sv
rtl/tap/tq_cmd_decode.sv
rtl/tap/tq_cmd_tap.sv
rtl/budget/tq_act_window.sv
rtl/budget/tq_act_split.sv
rtl/budget/tq_act_budget.sv
rtl/budget/tq_tenant.sv
rtl/gate/tq_gate_pick.sv
rtl/gate/tq_gate_hold.sv
rtl/gate/tq_gate_starve.sv
rtl/gate/tq_gate.sv
dv/formal/tq_formal_cfg.sv
dv/formal/tq_formal_tenant.sv
dv/formal/tq_formal_tenant_window.sv
