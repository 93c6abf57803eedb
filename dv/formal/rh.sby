[tasks]
bound
claim
reach

[options]
~reach: mode prove
~reach: depth 2
reach: mode bmc
reach: depth 16
reach: expect fail
timeout 1200

[engines]
smtbmc bitwuzla

[script]
bound: read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_issue_if.sv tq_rh_if.sv tq_rh_steer.sv tq_formal_issue.sv tq_formal_rh.sv --top tq_formal_rh -G LITERAL=0
claim: read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_issue_if.sv tq_rh_if.sv tq_rh_steer.sv tq_formal_issue.sv tq_formal_rh.sv --top tq_formal_rh -G LITERAL=1 -G GAP_MAX=15 -G BURST_MAX=7 -G COUNT_W=10
reach: read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_issue_if.sv tq_rh_if.sv tq_rh_steer.sv tq_formal_issue.sv tq_formal_rh.sv --top tq_formal_rh -G LITERAL=1 -G REACH=1 -G GAP_MAX=3 -G BURST_MAX=2
prep -top tq_formal_rh

[files]
rtl/pkg/tq_pkg.sv
rtl/csr/tq_csr_pkg.sv
rtl/if/tq_cfg_if.sv
rtl/if/tq_issue_if.sv
rtl/if/tq_rh_if.sv
rtl/rh/tq_rh_steer.sv
dv/formal/tq_formal_issue.sv
dv/formal/tq_formal_rh.sv
