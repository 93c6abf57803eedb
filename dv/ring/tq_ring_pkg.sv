package tq_ring_pkg;
  import tq_pkg::*;

  `include "tq_ring_types.svh"
  `include "tq_pool_ref.svh"
  `include "tq_ring_hop.svh"
  `include "tq_chan_power.svh"
  `include "tq_ring_sb.svh"
  `include "tq_ring.svh"
  `include "tq_ring_test.svh"
  `include "tq_ring_random.svh"
  `include "tq_ring_directed.svh"
  `include "tq_ring_steady.svh"
  `include "tq_ring_case.svh"
endpackage
