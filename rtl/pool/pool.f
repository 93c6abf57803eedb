rtl/pool/tq_pool_visit.sv
rtl/pool/tq_pool.sv
