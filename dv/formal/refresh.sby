[tasks]
guard ref_guard
raa_0_0 ref_guard raa
raa_0_1 ref_guard raa
raa_1_0 ref_guard raa
raa_1_1 ref_guard raa
gate

[options]
mode prove
timeout 1200
guard: depth 2
raa: depth 1
gate: depth 1

[engines]
smtbmc bitwuzla

[script]
guard: read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_issue_if.sv tq_rh_if.sv tq_telem_if.sv tq_ref_if.sv tq_ref_rank.sv tq_ref_raa.sv tq_ref_guard.sv tq_formal_cfg.sv tq_formal_issue.sv tq_formal_ref.sv --top tq_formal_ref -G PROOF=0
raa_0_0: read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_issue_if.sv tq_rh_if.sv tq_telem_if.sv tq_ref_if.sv tq_ref_rank.sv tq_ref_raa.sv tq_ref_guard.sv tq_formal_cfg.sv tq_formal_issue.sv tq_formal_ref.sv --top tq_formal_ref -G PROOF=1 -G RAA_SUBCH=0 -G RAA_RANK=0
raa_0_1: read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_issue_if.sv tq_rh_if.sv tq_telem_if.sv tq_ref_if.sv tq_ref_rank.sv tq_ref_raa.sv tq_ref_guard.sv tq_formal_cfg.sv tq_formal_issue.sv tq_formal_ref.sv --top tq_formal_ref -G PROOF=1 -G RAA_SUBCH=0 -G RAA_RANK=1
raa_1_0: read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_issue_if.sv tq_rh_if.sv tq_telem_if.sv tq_ref_if.sv tq_ref_rank.sv tq_ref_raa.sv tq_ref_guard.sv tq_formal_cfg.sv tq_formal_issue.sv tq_formal_ref.sv --top tq_formal_ref -G PROOF=1 -G RAA_SUBCH=1 -G RAA_RANK=0
raa_1_1: read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_issue_if.sv tq_rh_if.sv tq_telem_if.sv tq_ref_if.sv tq_ref_rank.sv tq_ref_raa.sv tq_ref_guard.sv tq_formal_cfg.sv tq_formal_issue.sv tq_formal_ref.sv --top tq_formal_ref -G PROOF=1 -G RAA_SUBCH=1 -G RAA_RANK=1
ref_guard: prep -top tq_formal_ref
gate: read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_faw_if.sv tq_budget_if.sv tq_cas_if.sv tq_ref_if.sv tq_therm_if.sv tq_ecredit_if.sv tq_tenant_if.sv tq_issue_if.sv tq_rh_if.sv tq_gate_pick.sv tq_gate_hold.sv tq_gate_starve.sv tq_gate.sv tq_formal_cfg.sv tq_gate_model.sv tq_formal_gate.sv --top tq_formal_gate -G PROOF=1
gate: prep -top tq_formal_gate

[files]
rtl/pkg/tq_pkg.sv
rtl/csr/tq_csr_pkg.sv
rtl/if/tq_cfg_if.sv
rtl/if/tq_issue_if.sv
rtl/if/tq_rh_if.sv
rtl/if/tq_ref_if.sv
dv/formal/tq_formal_cfg.sv
ref_guard:
rtl/if/tq_telem_if.sv
rtl/ref/tq_ref_rank.sv
rtl/ref/tq_ref_raa.sv
rtl/ref/tq_ref_guard.sv
dv/formal/tq_formal_issue.sv
dv/formal/tq_formal_ref.sv
gate:
rtl/if/tq_cand_if.sv
rtl/if/tq_faw_if.sv
rtl/if/tq_budget_if.sv
rtl/if/tq_cas_if.sv
rtl/if/tq_therm_if.sv
rtl/if/tq_ecredit_if.sv
rtl/if/tq_tenant_if.sv
rtl/gate/tq_gate_pick.sv
rtl/gate/tq_gate_hold.sv
rtl/gate/tq_gate_starve.sv
rtl/gate/tq_gate.sv
rtl/chk/tq_gate_model.sv
dv/formal/tq_formal_gate.sv
