// Thermal steps, the qualified emergency level and power-down requests, from tq_thermal.
interface tq_therm_if;
  import tq_pkg::*;

  logic                                emergency;  // qualified level, drives the gate directly
  logic                                emergency_rise;
  logic [NUM_DIMMS-1:0][   STEP_W-1:0] step;
  logic [NUM_DIMMS-1:0]                step_change;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] pd_req;

  modport thermal(
      output emergency,
      output emergency_rise,
      output step,
      output step_change,
      output pd_req
  );
  modport unit(
      input emergency,
      input emergency_rise,
      input step,
      input step_change,
      input pd_req
  );
endinterface
