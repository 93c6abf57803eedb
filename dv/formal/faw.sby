[options]
mode prove
timeout 1200
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D TQ_RANKS_PER_SUBCH=2 tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_issue_if.sv tq_faw_if.sv tq_faw_rank.sv tq_faw_track.sv tq_formal_cfg.sv tq_formal_issue.sv tq_formal_faw.sv --top tq_formal_faw
prep -top tq_formal_faw

[files]
rtl/pkg/tq_pkg.sv
rtl/csr/tq_csr_pkg.sv
rtl/if/tq_cfg_if.sv
rtl/if/tq_issue_if.sv
rtl/if/tq_faw_if.sv
rtl/faw/tq_faw_rank.sv
rtl/faw/tq_faw_track.sv
dv/formal/tq_formal_cfg.sv
dv/formal/tq_formal_issue.sv
dv/formal/tq_formal_faw.sv
