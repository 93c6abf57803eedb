[tasks]
step four step_rule
window four window_rule
reach four reach_rule
step_eight eight step_rule
window_eight eight window_rule
reach_eight eight reach_rule

[options]
step_rule: mode prove
step_rule: depth 1
window_rule: mode prove
window_rule: depth 1
reach_rule: mode bmc
reach_rule: depth 16
reach_rule: expect fail
timeout 1200

[engines]
smtbmc bitwuzla

[script]
four:
step_rule: read_slang -D TQ_RANKS_PER_SUBCH=2 -D TQ_TENANTS=4 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_faw_if.sv tq_budget_if.sv tq_cas_if.sv tq_ref_if.sv tq_therm_if.sv tq_ecredit_if.sv tq_issue_if.sv tq_rh_if.sv tq_limit_if.sv tq_tenant_if.sv tq_telem_if.sv tq_cmd_decode.sv tq_cmd_tap.sv tq_faw_rank.sv tq_faw_track.sv tq_ref_rank.sv tq_ref_raa.sv tq_ref_guard.sv tq_act_window.sv tq_act_split.sv tq_act_budget.sv tq_tenant.sv tq_cas_credit.sv tq_cas_limit.sv tq_energy_credit.sv tq_gate_pick.sv tq_gate_hold.sv tq_gate_starve.sv tq_gate.sv tq_rh_steer.sv tq_decide.sv tq_formal_cfg.sv tq_formal_tenant_room.sv tq_formal_tenant_count.sv tq_formal_tenant.sv --top tq_formal_tenant -G PROOF=0
window_rule: read_slang -D TQ_RANKS_PER_SUBCH=2 -D TQ_TENANTS=4 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_issue_if.sv tq_tenant_if.sv tq_act_window.sv tq_tenant.sv tq_formal_cfg.sv tq_formal_tenant_room.sv tq_formal_issue.sv tq_formal_tenant_count.sv tq_formal_tenant_window.sv --top tq_formal_tenant_window
reach_rule: read_slang -D TQ_RANKS_PER_SUBCH=2 -D TQ_TENANTS=4 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_faw_if.sv tq_budget_if.sv tq_cas_if.sv tq_ref_if.sv tq_therm_if.sv tq_ecredit_if.sv tq_issue_if.sv tq_rh_if.sv tq_limit_if.sv tq_tenant_if.sv tq_telem_if.sv tq_cmd_decode.sv tq_cmd_tap.sv tq_faw_rank.sv tq_faw_track.sv tq_ref_rank.sv tq_ref_raa.sv tq_ref_guard.sv tq_act_window.sv tq_act_split.sv tq_act_budget.sv tq_tenant.sv tq_cas_credit.sv tq_cas_limit.sv tq_energy_credit.sv tq_gate_pick.sv tq_gate_hold.sv tq_gate_starve.sv tq_gate.sv tq_rh_steer.sv tq_decide.sv tq_formal_cfg.sv tq_formal_tenant_room.sv tq_formal_tenant_count.sv tq_formal_tenant.sv --top tq_formal_tenant -G PROOF=1 -G MAX_BUCKET_LEN=4
--
eight:
step_rule: read_slang -D TQ_RANKS_PER_SUBCH=2 -D TQ_TENANTS=8 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_faw_if.sv tq_budget_if.sv tq_cas_if.sv tq_ref_if.sv tq_therm_if.sv tq_ecredit_if.sv tq_issue_if.sv tq_rh_if.sv tq_limit_if.sv tq_tenant_if.sv tq_telem_if.sv tq_cmd_decode.sv tq_cmd_tap.sv tq_faw_rank.sv tq_faw_track.sv tq_ref_rank.sv tq_ref_raa.sv tq_ref_guard.sv tq_act_window.sv tq_act_split.sv tq_act_budget.sv tq_tenant.sv tq_cas_credit.sv tq_cas_limit.sv tq_energy_credit.sv tq_gate_pick.sv tq_gate_hold.sv tq_gate_starve.sv tq_gate.sv tq_rh_steer.sv tq_decide.sv tq_formal_cfg.sv tq_formal_tenant_room.sv tq_formal_tenant_count.sv tq_formal_tenant.sv --top tq_formal_tenant -G PROOF=0
window_rule: read_slang -D TQ_RANKS_PER_SUBCH=2 -D TQ_TENANTS=8 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_issue_if.sv tq_tenant_if.sv tq_act_window.sv tq_tenant.sv tq_formal_cfg.sv tq_formal_tenant_room.sv tq_formal_issue.sv tq_formal_tenant_count.sv tq_formal_tenant_window.sv --top tq_formal_tenant_window
reach_rule: read_slang -D TQ_RANKS_PER_SUBCH=2 -D TQ_TENANTS=8 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_cand_if.sv tq_faw_if.sv tq_budget_if.sv tq_cas_if.sv tq_ref_if.sv tq_therm_if.sv tq_ecredit_if.sv tq_issue_if.sv tq_rh_if.sv tq_limit_if.sv tq_tenant_if.sv tq_telem_if.sv tq_cmd_decode.sv tq_cmd_tap.sv tq_faw_rank.sv tq_faw_track.sv tq_ref_rank.sv tq_ref_raa.sv tq_ref_guard.sv tq_act_window.sv tq_act_split.sv tq_act_budget.sv tq_tenant.sv tq_cas_credit.sv tq_cas_limit.sv tq_energy_credit.sv tq_gate_pick.sv tq_gate_hold.sv tq_gate_starve.sv tq_gate.sv tq_rh_steer.sv tq_decide.sv tq_formal_cfg.sv tq_formal_tenant_room.sv tq_formal_tenant_count.sv tq_formal_tenant.sv --top tq_formal_tenant -G PROOF=1 -G MAX_BUCKET_LEN=4
--

# The gate takes the permits of the tFAW tracker, refresh guard, CAS limiter, energy credit and
# steering unit free, and the hot mask too. Exactly ten wires must match, so a rename in tq_decide
# stops the proof build. The cut comes before prep, which would otherwise fold a permit that its
# unit holds constant into the gate.
~window_rule:
hierarchy -top tq_formal_tenant
proc
select -assert-count 10 w:u_decide.faw_if.first_slot w:u_decide.cas_if.* w:u_decide.ref_if.col_exempt w:u_decide.ref_if.act_block w:u_decide.ref_if.hot w:u_decide.ecredit_if.permit w:u_decide.rh_if.permit
cutpoint w:u_decide.faw_if.first_slot w:u_decide.cas_if.* w:u_decide.ref_if.col_exempt w:u_decide.ref_if.act_block w:u_decide.ref_if.hot w:u_decide.ecredit_if.permit w:u_decide.rh_if.permit
--

step_rule: prep -top tq_formal_tenant
window_rule: prep -top tq_formal_tenant_window
reach_rule: prep -top tq_formal_tenant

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
rtl/if/tq_rh_if.sv
rtl/if/tq_limit_if.sv
rtl/if/tq_tenant_if.sv
rtl/if/tq_telem_if.sv
rtl/tap/tq_cmd_decode.sv
rtl/tap/tq_cmd_tap.sv
rtl/faw/tq_faw_rank.sv
rtl/faw/tq_faw_track.sv
rtl/ref/tq_ref_rank.sv
rtl/ref/tq_ref_raa.sv
rtl/ref/tq_ref_guard.sv
rtl/budget/tq_act_window.sv
rtl/budget/tq_act_split.sv
rtl/budget/tq_act_budget.sv
rtl/budget/tq_tenant.sv
rtl/cas/tq_cas_credit.sv
rtl/cas/tq_cas_limit.sv
rtl/cas/tq_energy_credit.sv
rtl/gate/tq_gate_pick.sv
rtl/gate/tq_gate_hold.sv
rtl/gate/tq_gate_starve.sv
rtl/gate/tq_gate.sv
rtl/rh/tq_rh_steer.sv
rtl/top/tq_decide.sv
dv/formal/tq_formal_cfg.sv
dv/formal/tq_formal_tenant_room.sv
dv/formal/tq_formal_issue.sv
dv/formal/tq_formal_tenant_count.sv
dv/formal/tq_formal_tenant.sv
dv/formal/tq_formal_tenant_window.sv
