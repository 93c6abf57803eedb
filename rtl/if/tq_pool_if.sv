// Budget pooling between tq_pool, the power loop and the statistics unit.
interface tq_pool_if;
  import tq_pkg::*;

  // LOOP TO POOL
  logic [MW_W-1:0] meas_mw;  // measurement of the last step
  logic            meas_valid;  // a step has measured since the power cap was entered
  logic            bound;  // the credit withheld in the measured period

  // POOL TO LOOP
  logic [MW_W-1:0] limit;  // effective limit, clipped to 0..65535
  logic            in_use;  // rejoin, enabled or drain
  logic            rejoin;

  // POOL TO STATISTICS
  pool_event_t     events;
  pool_state_t     state;

  modport loop(
      output meas_mw,
      output meas_valid,
      output bound,
      input limit,
      input in_use,
      input rejoin
  );
  modport pool(
      input meas_mw,
      input meas_valid,
      input bound,
      output limit,
      output in_use,
      output rejoin,
      output events,
      output state
  );
  modport stats(
      input events,
      input state
  );
endinterface
