[tasks]
unit
track
share
balance
sum
lemma
reach

[options]
unit: mode prove
unit: depth 3
track: mode prove
track: depth 1
share: mode prove
share: depth 1
balance: mode prove
balance: depth 1
sum: mode prove
sum: depth 1
lemma: mode prove
lemma: depth 1
reach: mode bmc
reach: depth 110
# The reach flags stay set, so a trace that ends before step 105 also fails there
reach: skip 105
reach: expect fail
reach: vcd_sim on
timeout 600

[engines]
unit: smtbmc bitwuzla
track: smtbmc bitwuzla
share: smtbmc bitwuzla
balance: smtbmc bitwuzla
sum: smtbmc bitwuzla
lemma: smtbmc yices
reach: smtbmc --nounroll yices

[script]
unit: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_view.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_share.sv tq_formal_pool_balance.sv tq_formal_pool_sum.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool_alone
unit: prep -top tq_formal_pool_alone

track: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_view.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_share.sv tq_formal_pool_balance.sv tq_formal_pool_sum.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool
track: prep -top tq_formal_pool
track: chformal -remove a:src=*tq_formal_pool_ports.sv*
track: chformal -assert2assume a:src=*tq_formal_pool_unit.sv*
track: cutpoint w:*.u_visit.borrowed_next w:*.u_visit.lent_next w:*.u_visit.claim_next w:*.u_visit.free_next w:*.u_visit.recall_next w:*.u_visit.free_sum w:*.u_visit.recall_sum w:*.u_visit.lend w:*.u_visit.borrow w:*.u_visit.recall_raised
track: chformal -assert -remove a:src=tq_formal_pool.sv* a:src=*tq_formal_pool_share.sv* a:src=*tq_formal_pool_balance.sv* a:src=*tq_formal_pool_sum.sv*

share: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_view.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_share.sv tq_formal_pool_balance.sv tq_formal_pool_sum.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool
share: prep -top tq_formal_pool
share: chformal -remove a:src=*tq_formal_pool_ports.sv*
share: chformal -assert2assume a:src=*tq_formal_pool_unit.sv* a:src=*tq_formal_pool_track.sv*
share: cutpoint w:*.u_visit.borrowed_next w:*.u_visit.lent_next w:*.u_visit.claim_next w:*.u_visit.free_next w:*.u_visit.recall_next w:*.u_visit.free_sum w:*.u_visit.recall_sum w:*.u_visit.lend w:*.u_visit.borrow w:*.u_visit.recall_raised
share: chformal -assert -remove a:src=tq_formal_pool.sv* a:src=*tq_formal_pool_balance.sv* a:src=*tq_formal_pool_sum.sv*

balance: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_view.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_share.sv tq_formal_pool_balance.sv tq_formal_pool_sum.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool
balance: prep -top tq_formal_pool
balance: chformal -remove a:src=*tq_formal_pool_ports.sv*
balance: chformal -assert2assume a:src=*tq_formal_pool_unit.sv* a:src=*tq_formal_pool_track.sv* a:src=*tq_formal_pool_share.sv*
balance: cutpoint w:*.u_visit.borrowed_next w:*.u_visit.lent_next w:*.u_visit.claim_next w:*.u_visit.free_next w:*.u_visit.recall_next w:*.u_visit.free_sum w:*.u_visit.recall_sum w:*.u_visit.lend w:*.u_visit.borrow w:*.u_visit.recall_raised
balance: chformal -assert -remove a:src=tq_formal_pool.sv* a:src=*tq_formal_pool_sum.sv*

sum: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_view.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_share.sv tq_formal_pool_balance.sv tq_formal_pool_sum.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool
sum: prep -top tq_formal_pool
sum: chformal -remove a:src=*tq_formal_pool_ports.sv*
sum: chformal -assert2assume a:src=*tq_formal_pool_unit.sv* a:src=*tq_formal_pool_track.sv* a:src=*tq_formal_pool_share.sv* a:src=*tq_formal_pool_balance.sv* a:src=*tq_formal_pool_sum.sv*
sum: cutpoint w:*.u_visit.borrowed_next w:*.u_visit.lent_next w:*.u_visit.claim_next w:*.u_visit.free_next w:*.u_visit.recall_next w:*.u_visit.free_sum w:*.u_visit.recall_sum w:*.u_visit.lend w:*.u_visit.borrow w:*.u_visit.recall_raised

lemma: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_view.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_share.sv tq_formal_pool_balance.sv tq_formal_pool_sum.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool_sum
lemma: prep -top tq_formal_pool_sum

reach: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_view.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_share.sv tq_formal_pool_balance.sv tq_formal_pool_sum.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool -G LEASE_MAX=16 -G ROUND_MAX=16 -G REACH=1
reach: prep -top tq_formal_pool
reach: chformal -remove a:src=*tq_formal_pool_ports.sv* a:src=*tq_formal_pool_unit.sv* a:src=*tq_formal_pool_track.sv*
reach: chformal -assert -remove a:src=tq_formal_pool.sv* a:src=*tq_formal_pool_share.sv* a:src=*tq_formal_pool_balance.sv* a:src=*tq_formal_pool_sum.sv*

[files]
rtl/pkg/tq_pkg.sv
rtl/csr/tq_csr_pkg.sv
rtl/if/tq_cfg_if.sv
rtl/if/tq_pool_if.sv
rtl/pool/tq_pool_visit.sv
rtl/pool/tq_pool.sv
dv/formal/tq_formal_pool_view.sv
dv/formal/tq_formal_pool_unit.sv
dv/formal/tq_formal_pool_ports.sv
dv/formal/tq_formal_pool_track.sv
dv/formal/tq_formal_pool_share.sv
dv/formal/tq_formal_pool_balance.sv
dv/formal/tq_formal_pool_sum.sv
dv/formal/tq_formal_pool_reach.sv
dv/formal/tq_formal_pool.sv
