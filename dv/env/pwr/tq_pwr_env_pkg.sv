package tq_pwr_env_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;

  // PROBES OF THE CREDIT AND THE LOOP
  // Written by the modules of tq_pwr_probe.sv, which are bound into the RTL units.
  typedef struct {
    int measured;
    int setpoint;
    bit freeze;
    int budget;
    int est_mw;
    int est_cmd_mw;
    longint cycle;  // finish cycle, numbered from 1 after reset
  } probe_step_t;

  longint probe_force_cycles;  // cycles with the credit in force
  longint probe_depth_cycles;  // of those, cycles whose update was capped at the depth
  longint probe_refill;  // refill added in force, 1/16 pJ
  longint probe_lost;  // refill dropped by the cap, 1/16 pJ
  longint probe_credit_out;  // throttle leave-outs with the credit closed
  longint probe_credit_only;  // of those, leave-outs that no other throttle refused
  longint probe_other_out;  // throttle leave-outs that another throttle refused
  probe_step_t probe_steps[$];
  int probe_source = -1;  // pwr_src of the last cycle, -1 before the first one out of reset
  longint probe_est_cycles[$];  // est_valid pulses, numbered from 1 after reset

  `include "tq_dram_power.svh"
  `include "tq_telem_model.svh"
  `include "tq_therm_check.svh"
  `include "tq_temp_model.svh"
  `include "tq_emer_driver.svh"
  `include "tq_pwr_env.svh"
endpackage
