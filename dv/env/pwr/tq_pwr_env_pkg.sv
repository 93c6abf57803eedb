package tq_pwr_env_pkg;
  import tq_pkg::*;
  import tq_cmd_env_pkg::*;

  `include "tq_dram_power.svh"
  `include "tq_telem_model.svh"
  `include "tq_therm_check.svh"
  `include "tq_temp_model.svh"
  `include "tq_emer_driver.svh"
  `include "tq_pwr_env.svh"
endpackage
