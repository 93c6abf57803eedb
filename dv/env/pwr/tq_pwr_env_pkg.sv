package tq_pwr_env_pkg;
  import tq_pkg::*;
endpackage
