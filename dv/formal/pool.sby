[tasks]
unit
ring

[options]
mode prove
timeout 1200
unit: depth 3
ring: depth 1

[engines]
smtbmc bitwuzla

[script]
unit: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_unit.sv tq_formal_pool.sv --top tq_formal_pool_alone
unit: prep -top tq_formal_pool_alone
ring: read_slang tq_pkg.sv tq_csr_pkg.sv tq_cfg_if.sv tq_pool_if.sv tq_pool_visit.sv tq_pool.sv tq_formal_pool_unit.sv tq_formal_pool.sv --top tq_formal_pool
ring: prep -top tq_formal_pool
ring: chformal -assert2assume a:src=*tq_formal_pool_unit.sv*

[files]
rtl/pkg/tq_pkg.sv
rtl/csr/tq_csr_pkg.sv
rtl/if/tq_cfg_if.sv
rtl/if/tq_pool_if.sv
rtl/pool/tq_pool_visit.sv
rtl/pool/tq_pool.sv
dv/formal/tq_formal_pool_unit.sv
dv/formal/tq_formal_pool.sv
