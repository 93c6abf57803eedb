[options]
mode prove
timeout 300
depth 4

[engines]
smtbmc yices

[script]
read_slang tq_pkg.sv tq_cfg_if.sv tq_issue_if.sv tq_faw_if.sv tq_faw_rank.sv tq_faw_track.sv tq_formal_faw.sv --top tq_formal_faw
prep -top tq_formal_faw

[files]
rtl/pkg/tq_pkg.sv
rtl/if/tq_cfg_if.sv
rtl/if/tq_issue_if.sv
rtl/if/tq_faw_if.sv
rtl/faw/tq_faw_rank.sv
rtl/faw/tq_faw_track.sv
dv/formal/tq_formal_faw.sv
