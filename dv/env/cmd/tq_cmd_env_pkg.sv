package tq_cmd_env_pkg;
  import tq_pkg::*;

  `include "tq_cmd_types.svh"
  `include "tq_timebase_model.svh"
  `include "tq_limit_model.svh"
  `include "tq_tenant_model.svh"
  `include "tq_budget_model.svh"
  `include "tq_rh_model.svh"
  `include "tq_cas_model.svh"
  typedef class tq_permits;
  `include "tq_ref_guard_model.svh"
  `include "tq_cmd_ref_model.svh"
  `include "tq_leave_rules.svh"
  `include "tq_dram_model.svh"
  `include "tq_sched_model.svh"
  `include "tq_cmd_scoreboard.svh"
  `include "tq_cmd_cov.svh"
  `include "tq_cmd_player.svh"
  `include "tq_cmd_env.svh"
endpackage
