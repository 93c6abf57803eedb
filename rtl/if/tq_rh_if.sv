// Row-hammer steering state from tq_rh_steer: permits, settings in force and dropped charges.
interface tq_rh_if;
  import tq_pkg::*;

  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] permit;  // registered, a hot activate of the rank may pass
  logic [RAA_W-1:0] hot_level;  // RH_HOT in force
  logic in_force;  // steering in force
  logic [RH_GAP_W-1:0] gap;  // RH_GAP in force
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] dropped;  // one-cycle pulse, a charge fell below the floor

  modport steer(
      output permit,
      output hot_level,
      output in_force,
      output gap,
      output dropped
  );
  modport source(output hot_level, output in_force, output gap, output dropped);
  modport gate(input permit);
  modport ref_guard(input hot_level);
  modport stats(input hot_level, input in_force, input gap, input dropped);
endinterface
