[options]
mode prove
timeout 1200
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_faw_if.sv tq_budget_if.sv tq_cas_if.sv tq_ref_if.sv tq_therm_if.sv tq_ecredit_if.sv tq_tenant_if.sv tq_issue_if.sv tq_rh_if.sv tq_gate_pick.sv tq_gate_hold.sv tq_gate_starve.sv tq_gate.sv tq_formal_cfg.sv tq_gate_model.sv tq_formal_gate.sv --top tq_formal_gate -G PROOF=0
prep -top tq_formal_gate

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
rtl/if/tq_tenant_if.sv
rtl/if/tq_issue_if.sv
rtl/if/tq_rh_if.sv
rtl/gate/tq_gate_pick.sv
rtl/gate/tq_gate_hold.sv
rtl/gate/tq_gate_starve.sv
rtl/gate/tq_gate.sv
dv/formal/tq_formal_cfg.sv
rtl/chk/tq_gate_model.sv
dv/formal/tq_formal_gate.sv
