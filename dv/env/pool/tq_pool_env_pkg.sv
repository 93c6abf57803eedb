package tq_pool_env_pkg;
  import tq_pkg::*;

  `include "dv/env/pool/tq_pool_inst.svh"
  `include "dv/env/pool/tq_pool_node.svh"
  `include "dv/env/pool/tq_pool_dut.svh"
  `include "dv/env/pool/tq_pool_ring.svh"
endpackage
