[tasks]
unit
track
ring
ring_bmc
reach

[options]
unit: mode prove
unit: depth 3
track: mode prove
track: depth 1
ring: mode prove
ring: depth 1
ring_bmc: mode bmc
ring_bmc: depth 100
reach: mode bmc
reach: depth 100
reach: expect fail
timeout 300

[engines]
unit: smtbmc bitwuzla
track: smtbmc bitwuzla
ring: smtbmc bitwuzla
ring_bmc: abc bmc3
reach: abc bmc3 -S 80

[script]
unit: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool_alone --top tq_formal_pool
track: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool_alone --top tq_formal_pool
ring: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool_alone --top tq_formal_pool
ring_bmc: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool_alone --top tq_formal_pool -G LEASE_MAX=16 -G ROUND_MAX=13
reach: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_unit.sv tq_formal_pool_ports.sv tq_formal_pool_track.sv tq_formal_pool_reach.sv tq_formal_pool.sv --top tq_formal_pool_alone --top tq_formal_pool -G LEASE_MAX=16 -G ROUND_MAX=13 -G REACH=1
unit: prep -top tq_formal_pool_alone
track: prep -top tq_formal_pool
track: chformal -remove a:src=*tq_formal_pool_ports.sv*
track: chformal -assert2assume a:src=*tq_formal_pool_unit.sv*
track: cutpoint w:*.u_visit.borrowed_next w:*.u_visit.lent_next w:*.u_visit.claim_next w:*.u_visit.free_next w:*.u_visit.recall_next w:*.u_visit.free_sum w:*.u_visit.recall_sum w:*.u_visit.lend w:*.u_visit.borrow w:*.u_visit.recall_raised
track: chformal -assert -remove a:src=tq_formal_pool.sv*
ring: prep -top tq_formal_pool
ring: chformal -remove a:src=*tq_formal_pool_ports.sv*
ring: chformal -assert2assume a:src=*tq_formal_pool_unit.sv*
ring: cutpoint w:*.u_visit.borrowed_next w:*.u_visit.lent_next w:*.u_visit.claim_next w:*.u_visit.free_next w:*.u_visit.recall_next w:*.u_visit.free_sum w:*.u_visit.recall_sum w:*.u_visit.lend w:*.u_visit.borrow w:*.u_visit.recall_raised
ring: chformal -assert2assume a:src=*tq_formal_pool_track.sv*
ring_bmc: prep -top tq_formal_pool
ring_bmc: chformal -remove a:src=*tq_formal_pool_ports.sv*
ring_bmc: chformal -assert2assume a:src=*tq_formal_pool_unit.sv*
ring_bmc: cutpoint w:*.u_visit.borrowed_next w:*.u_visit.lent_next w:*.u_visit.claim_next w:*.u_visit.free_next w:*.u_visit.recall_next w:*.u_visit.free_sum w:*.u_visit.recall_sum w:*.u_visit.lend w:*.u_visit.borrow w:*.u_visit.recall_raised
ring_bmc: chformal -assert2assume a:src=*tq_formal_pool_track.sv*
reach: prep -top tq_formal_pool
reach: chformal -remove a:src=*tq_formal_pool_ports.sv*
reach: chformal -assert2assume a:src=*tq_formal_pool_unit.sv*
reach: chformal -assert2assume a:src=*tq_formal_pool_track.sv*
reach: chformal -assert -remove a:src=tq_formal_pool.sv*

[files]
rtl/pkg/tq_pkg.sv
rtl/csr/tq_csr_pkg.sv
rtl/if/tq_cfg_if.sv
rtl/if/tq_pool_if.sv
rtl/pool/tq_pool_visit.sv
rtl/pool/tq_pool.sv
dv/formal/tq_formal_pool_unit.sv
dv/formal/tq_formal_pool_ports.sv
dv/formal/tq_formal_pool_track.sv
dv/formal/tq_formal_pool_reach.sv
dv/formal/tq_formal_pool.sv
